"""Fine timing unit cases and their check."""

import argparse
import json
import os
import sys
import time
from dataclasses import asdict, dataclass, field

import numpy as np

from ck_model import air, channel, timing
from ck_model.rx import opening_late
from ck_model.seeds import named_rng
from ck_model.timing import REASON_LATE, REASON_NO_PATH, REASON_OK, REASON_POLARITY, REASON_WEAK

CASE_WORDS = 24
RESET_CYCLES = 3
NEVER = 0xFFFF
FALL_DELAY = 16
DETECTOR_DELAY = 64
CORR_PAIRS = air.FFT_N // 2
FALL_LAG = 9
PIDX_MOD = 1 << 15
ORIGIN_PAIRS_BEFORE_FALL = 128
REASON_NAMES = ["ok", "late", "no path", "polarity", "weak"]
LATENCY_ENERGY = 32
LATENCY_CHECK = 24
TABLES = air.make_tables()


@dataclass
class Case:
    name: str
    cp: int = 64
    paths: list = field(default_factory=lambda: [(0, 1.0)])
    snr_db: float = 30.0
    nc: int = 1
    backoff: int = 8
    tol: int = 16
    search_len: int = None
    peak_frac: int = 32
    ls2_gain: float = -1.0
    pattern: tuple = None
    dead: tuple = ()
    profile: bool = False
    gap_rate: float = 0.0
    pidx_base: int = 0x100
    lead: int = 200
    pkt: int = 0
    abort_after: int = None
    reopen_after: int = 10
    reopen_shift: int = 0
    reset_after: int = None
    fall_late: int = None
    origin_before: int = None
    start_pair_at: int = None
    expect: object = REASON_OK
    exact_first: bool = False
    isi_free: bool = False


CASES = [
    Case("single_path", nc=1, exact_first=True),
    Case("weak_first_echo_40", paths=[(0, 0.5), (40, 1.0)], snr_db=10.0, nc=48, isi_free=True),
    Case("nc_1_cp_128", cp=128, nc=1, exact_first=True, pkt=1),
    Case("nc_64_cp_64", nc=64, paths=[(0, 0.6), (12, 1.0)], snr_db=15.0, backoff=0, tol=0),
    Case("nc_64_cp_128", cp=128, nc=64, paths=[(0, 0.6), (30, 1.0)], snr_db=15.0, backoff=40,
         isi_free=True),
    Case("tol_16_echo_40", paths=[(0, 0.5), (40, 1.0)], snr_db=10.0, nc=48, tol=16, isi_free=True),
    Case("tol_64_echo_40", paths=[(0, 0.5), (40, 1.0)], snr_db=10.0, nc=48, tol=64, isi_free=True),
    Case("no_sign_flip", ls2_gain=1.0, expect=REASON_POLARITY),
    Case("weak_ls2", ls2_gain=-0.2, expect=REASON_WEAK),
    Case("empty_search", search_len=0, expect=REASON_NO_PATH),
    Case("silence", paths=[(0, 0.0)], snr_db=200.0, nc=4, expect=REASON_NO_PATH),
    Case("silence_after_ls1", ls2_gain=0.0, snr_db=200.0, expect=REASON_NO_PATH),
    Case("peak_at_fraction", pattern=(4, 2), snr_db=200.0, peak_frac=64, exact_first=True),
    Case("peak_below_fraction", pattern=(4, 2), snr_db=200.0, peak_frac=65, expect=REASON_WEAK),
    Case("equal_echoes_8_40", paths=[(0, 0.5), (8, 1.0), (40, 1.0)], snr_db=10.0, nc=48,
         isi_free=True),
    Case("theta_at_window_ends", pattern=(4, 4), snr_db=200.0, nc=48, search_len=79),
    Case("theta_at_window_ends_odd", pattern=(4, 4), snr_db=200.0, nc=48, search_len=79, lead=201),
    Case("gaps_and_wrap", paths=[(0, 0.5), (40, 1.0)], snr_db=10.0, nc=48, gap_rate=0.3,
         pidx_base=(0x10000 - 1300) // 2, isi_free=True),
    Case("abort_and_reopen", paths=[(0, 0.7), (5, 1.0)], nc=16, abort_after=20),
    Case("abort_and_reopen_at_once", paths=[(0, 0.7), (5, 1.0)], nc=16, abort_after=232,
         reopen_after=1, reopen_shift=48),
    Case("reset_before_search", paths=[(0, 0.7), (5, 1.0)], nc=16, reset_after=-400),
    Case("reset_during_search", paths=[(0, 0.7), (5, 1.0)], nc=16, reset_after=20, expect=None),
    Case("fall_at_deadline", nc=8, fall_late=0),
    Case("fall_after_deadline", nc=8, fall_late=1, expect=REASON_LATE),
    Case("fall_at_deadline_with_gaps", nc=8, fall_late=0, gap_rate=0.3),
    Case("fall_after_deadline_with_gaps", nc=8, fall_late=1, gap_rate=0.3, expect=REASON_LATE),
    Case("window_one_pair_before_origin", nc=8, origin_before=-1, expect=REASON_LATE),
    Case("window_one_pair_before_origin_odd", nc=8, backoff=9, origin_before=-1, expect=REASON_LATE),
    Case("window_at_origin", nc=8, origin_before=0),
    Case("window_at_origin_odd", nc=8, backoff=9, origin_before=0),
    Case("window_before_origin_with_gaps", nc=8, gap_rate=0.3, origin_before=-1, expect=REASON_LATE),
    Case("origin_behind_pair_wrap", nc=8, origin_before=1, start_pair_at=0),
    Case("origin_past_pair_wrap", nc=8, origin_before=-1, start_pair_at=PIDX_MOD - 1,
         expect=REASON_LATE),
    Case("origin_half_range_behind", nc=8, origin_before=PIDX_MOD // 2 - 1),
    Case("origin_half_range_ahead", nc=8, origin_before=PIDX_MOD // 2, expect=REASON_LATE),
]

LARGE_ONLY = [
    Case("dead_antenna", paths=[(0, 0.5), (40, 1.0)], snr_db=10.0, nc=48, dead=(3,),
         isi_free=True),
    Case("theta_at_window_ends_antennas_1_2", pattern=(4, 4), snr_db=200.0, nc=48, search_len=79, lead=201,
         dead=(0, 3)),
]

LARGE_CASES = ["weak_first_echo_40", "no_sign_flip", "gaps_and_wrap", "nc_64_cp_128", "dead_antenna",
               "theta_at_window_ends", "theta_at_window_ends_antennas_1_2"]


def settings_of(case):
    period = case.cp + air.FFT_N
    search_len = case.search_len
    if search_len is None:
        search_len = period - case.nc - 2 * case.tol
    return timing.TimingSettings(nc=case.nc, backoff=case.backoff, search_offset=-case.nc,
                                 search_len=search_len, tol=case.tol, ls2_peak_frac=case.peak_frac,
                                 cp_long=int(case.cp == air.CP_LONG))


def metrics(capture, long_coef):
    """Rounded correlation of every antenna and lambda at every full window, by the model's stages."""
    count = capture.shape[1] - air.FFT_N + 1
    rounded = [timing.correlate(row, long_coef, 0, count) for row in capture]
    fr_re = np.array([re for re, _ in rounded])
    fr_im = np.array([im for _, im in rounded])
    return fr_re, fr_im, timing.path_metric(rounded)


def decide(capture, settings, fall_index, base_sidx, late, origin):
    """The model's decision with its positions as 16-bit sample indices of the unit."""
    decision = timing.fine_timing(capture, TABLES.long_coef, fall_index, settings, late=late,
                                  origin=origin)
    for name in ("start", "estimate", "theta1", "theta2", "p1"):
        setattr(decision, name, (base_sidx + getattr(decision, name)) & 0xFFFF)
    return decision


def fields_of(decision):
    return {name: getattr(decision, name) for name in ("ok", "reason", "start", "estimate", "theta1", "theta2", "p1")}


def completing_pair(pair_entries, entry):
    """Pair that entered FALL_LAG cycles before a plateau fall, which the unit compares."""
    for pair, when in enumerate(pair_entries):
        if when == entry - FALL_LAG:
            return pair
    raise ValueError(f"no pair entered {FALL_LAG} cycles before the fall in entry {entry}")


def channel_taps(case, antenna, rng):
    """Taps of one antenna, from the case's paths or a drawn indoor profile."""
    if case.profile:
        return channel.indoor_profile(named_rng("timing/profile/" + case.name, antenna)).taps
    taps = np.zeros(max(d for d, _ in case.paths) + 1, complex)
    for delay, gain in case.paths:
        phase = 0.0 if case.pattern is not None else 2 * np.pi * rng.random()
        taps[delay] += gain * np.exp(1j * phase)
    return taps


def path_span(case):
    """First path delay and delay spread of antenna 0."""
    taps = channel_taps(case, 0, named_rng("timing/span"))
    delays = np.flatnonzero(np.abs(taps) > 0)
    if len(delays) == 0:
        return 0, 0
    return int(delays[0]), int(delays[-1] - delays[0])


def make_capture(case, num_ant):
    """Transmit one packet through fixed paths and return 12-bit samples per antenna."""
    packet = air.transmit(TABLES, num_data=2, cp=case.cp, seed="timing/" + case.name,
                          lead=case.lead, tail=256)
    samples = packet.samples.copy()
    ls2 = packet.ls1_start + packet.period
    ls1 = samples[packet.ls1_start:ls2]
    samples[ls2:ls2 + packet.period] = case.ls2_gain * ls1
    if case.ls2_gain == 0:
        samples[ls2:] = 0

    # Replace the long bodies by scaled coefficients, which the quantizer keeps exactly
    if case.pattern is not None:
        codes = TABLES.long_coef
        magnitude = np.where(codes & 1, 3, 1) * np.where(codes & 2, -1, 1)
        body = 32 * (magnitude[:, 0] + 1j * magnitude[:, 1])
        for start, scale in ((packet.ls1_start, case.pattern[0]), (ls2, -case.pattern[1])):
            symbol = scale * body
            samples[start:start + packet.period] = np.concatenate([symbol[-case.cp:], symbol])
    rng = named_rng("timing/channel/" + case.name)
    rows = []
    for antenna in range(num_ant):
        taps = channel_taps(case, antenna, rng)
        faded = np.convolve(samples, taps)[:len(samples)]
        noisy = channel.add_noise(faded, case.snr_db, packet.rms, rng)
        if antenna in case.dead:
            noisy = np.zeros_like(noisy)
        rows.append(channel.quantize(noisy))
    return packet, np.array(rows)


def stimulus_words(capture, gap_rate, rng):
    """One word per cycle, valid bit on top, antenna 0 and the earlier sample lowest."""
    num_ant, length = capture.shape
    words = []
    pair_entries = []
    for m in range(length // 2):
        while gap_rate and rng.random() < gap_rate:
            words.append(0)
        word = 1
        for a in reversed(range(num_ant)):
            for e in (1, 0):
                value = capture[a, 2 * m + e]
                word = (word << 12) | (int(value.imag) & 0xFFF)
                word = (word << 12) | (int(value.real) & 0xFFF)
        pair_entries.append(len(words))
        words.append(word)
    return words, pair_entries


def build_case(case, num_ant, first_entry):
    """Stimulus words, the case's table words and what the check needs."""
    packet, capture = make_capture(case, num_ant)
    settings = settings_of(case)
    period = settings.period
    words, pair_entries = stimulus_words(capture, case.gap_rate, named_rng("timing/gaps/" + case.name))

    # Place the plateau fall just after the short section
    fall_index = packet.ls1_start + FALL_DELAY
    theta_s = fall_index + settings.search_offset
    fall_entry = pair_entries[(fall_index + DETECTOR_DELAY) // 2] + FALL_LAG
    if case.fall_late is not None:
        fall_entry = pair_entries[theta_s // 2 + CORR_PAIRS + case.fall_late] + FALL_LAG
    fall2_entry = abort_entry = reset_entry = NEVER
    if case.abort_after is not None:
        abort_entry = fall_entry + case.abort_after
        fall2_entry = abort_entry + case.reopen_after
    if case.reset_after is not None:
        reset_entry = fall_entry + case.reset_after

    fall2_index = fall_index + case.reopen_shift
    opening = fall_entry
    if fall2_entry != NEVER:
        theta_s = fall2_index + settings.search_offset
        opening = fall2_entry
    first_delay, spread = path_span(case)

    # Decide a late opening by the pair that completed the fall, as one sample with a hold of one
    late = opening_late(2 * completing_pair(pair_entries, opening), 1, theta_s)

    # Place the origin well before the window, or a given number of pairs before the window start
    pidx_base = case.pidx_base
    origin = (fall_index >> 1) - ORIGIN_PAIRS_BEFORE_FALL
    if case.origin_before is not None:
        start = timing.fine_timing(capture, TABLES.long_coef, fall2_index, settings, late=late).start
        origin = (start >> 1) - case.origin_before
        if case.start_pair_at is not None:
            pidx_base = (case.start_pair_at - (start >> 1)) % PIDX_MOD
    base_sidx = 2 * pidx_base
    expected = decide(capture, settings, fall2_index, base_sidx, late, origin)
    decisions = int(case.expect is not None or case.profile)

    # Find the pairs that complete the last S and the check path
    def unwrap(position):
        return (position - base_sidx) & 0xFFFF

    theta1 = unwrap(expected.theta1)
    p1 = unwrap(expected.p1)
    pair_energy = (theta1 + period + settings.tol) // 2 + settings.nc // 2 + CORR_PAIRS
    pair_check = (p1 + period) // 2 + CORR_PAIRS
    latency_tick = max(pair_entries[pair_energy] + LATENCY_ENERGY,
                       pair_entries[pair_check] + LATENCY_CHECK)

    table = [first_entry, len(words), pidx_base & 0x7FFF, fall_entry, fall2_entry,
             abort_entry, reset_entry, (base_sidx + fall_index) & 0xFFFF,
             (case.pkt << 1) | int(settings.cp_long), settings.nc, settings.backoff,
             settings.search_offset & 0xFFF, settings.search_len, settings.tol, settings.ls2_peak_frac,
             (base_sidx + fall2_index) & 0xFFFF,
             decisions, (int(expected.ok) << 3) | expected.reason, expected.start, expected.estimate,
             expected.theta1, expected.theta2, expected.p1, (pidx_base + origin) % PIDX_MOD]
    assert len(table) == CASE_WORDS
    info = {
        "case": asdict(case),
        "pidx_base": pidx_base,
        "late_opening": late,
        "expected": fields_of(expected),
        "first_path": (base_sidx + packet.ls1_body + first_delay) & 0xFFFF,
        "spread": spread,
        "period": period,
        "decisions": decisions,
        "theta_s": theta_s,
        "clean_from": 0 if reset_entry == NEVER else 2 * (reset_entry + RESET_CYCLES),
        "search_last": theta1 + period + settings.tol,
        "latency_tick": latency_tick if case.gap_rate == 0 else None,
        "cycles": len(words),
    }
    return words, table, info


def indoor_cases(count):
    """Packets over drawn indoor profiles at 10 dB with the window settings of the target."""
    return [Case(f"indoor_{k}", profile=True, snr_db=10.0, nc=64, backoff=1, expect=None)
            for k in range(count)]


def generate(out_dir, num_ant, names, indoor):
    os.makedirs(out_dir, exist_ok=True)
    every = CASES + (LARGE_ONLY if num_ant > 1 else [])
    cases = [c for c in every if names is None or c.name in names] + indoor_cases(indoor)
    stimulus = []
    table = [len(cases)]
    infos = []
    for case in cases:
        words, case_table, info = build_case(case, num_ant, len(stimulus))
        print(f"timing: {case.name}: {len(words)} cycles, model {REASON_NAMES[info['expected']['reason']]}"
              f" theta1 {info['expected']['theta1']} theta2 {info['expected']['theta2']}"
              f" start {info['expected']['start']}", flush=True)
        stimulus += words
        table += case_table
        infos.append(info)
    digits = (1 + num_ant * 48 + 3) // 4
    with open(os.path.join(out_dir, "stimulus.hex"), "w") as handle:
        handle.writelines(f"{w:0{digits}x}\n" for w in stimulus)
    with open(os.path.join(out_dir, "cases.hex"), "w") as handle:
        handle.writelines(f"{w:08x}\n" for w in table)
    with open(os.path.join(out_dir, "coef.hex"), "w") as handle:
        handle.writelines(f"{(int(c[1]) << 2) | int(c[0]):x}\n" for c in TABLES.long_coef)
    with open(os.path.join(out_dir, "expected.json"), "w") as handle:
        json.dump({"num_ant": num_ant, "generated": time.time(), "cases": infos}, handle, indent=1)
    results = os.path.join(out_dir, "results.txt")
    if os.path.exists(results):
        os.remove(results)
    print(f"timing: {len(cases)} cases, {len(stimulus)} cycles, {num_ant} antenna(s)", flush=True)


def parse_results(path):
    rows = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts or parts[0] != "case":
                raise ValueError(f"unparsed result line: {line.strip()}")
            values = dict(zip(parts[2::2], (int(v) for v in parts[3::2])))
            rows[int(parts[1])] = values
    return rows


def read_trace(path, fields):
    """Traced pairs per case, leaving out pairs whose window still held unknown samples."""
    traces = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) != fields:
                raise ValueError(f"unparsed trace line: {line.strip()}")
            if any("x" in part or "z" in part for part in parts[2:]):
                continue
            values = [int(part) for part in parts]
            traces.setdefault(values[0], []).append(values[1:])
    return traces


def check_trace(case, pidx_base, num_ant, rows, energy_rows, first, last, clean_from):
    """Compare every traced lambda, antenna 0 correlation and searched S with the model."""
    _, capture = make_capture(Case(**{**case, "paths": [tuple(p) for p in case["paths"]]}), num_ant)
    fr_re, fr_im, lam = metrics(capture, TABLES.long_coef)
    base = 2 * pidx_base
    nc = case["nc"]

    # Compare S over both searches, lambda before the first position never entering
    energy_compared = 0
    if first is None:
        energy_rows = []
        first, last = 0, -1
    for pidx, sum_even, sum_odd in energy_rows:
        position = (2 * pidx - base) & 0xFFFF
        for offset, got in ((0, sum_even), (1, sum_odd)):
            theta = position + offset
            if first <= theta <= last:
                want = int(np.sum(lam[theta:theta + nc]))
                if got != want:
                    return 0, f"S at position {theta}: rtl {got} model {want}"
                energy_compared += 1
    if energy_compared < last - first + 1:
        return 0, f"only {energy_compared} S values compared of {last - first + 1}"

    compared = 0
    for pidx, lambda_even, lambda_odd, re_even, im_even, re_odd, im_odd in rows:
        position = (2 * pidx - base) & 0xFFFF
        if position + 1 >= len(lam) or position < clean_from:
            continue
        want = [lam[position], lam[position + 1], fr_re[0, position], fr_im[0, position],
                fr_re[0, position + 1], fr_im[0, position + 1]]
        got = [lambda_even, lambda_odd, re_even, im_even, re_odd, im_odd]
        if got != [int(w) for w in want]:
            return compared, f"metric at position {position}: rtl {got} model {[int(w) for w in want]}"
        compared += 1
    return compared, None


def check(out_dir):
    """Compare the unit's decisions with the model and apply the cases' own expectations."""
    with open(os.path.join(out_dir, "expected.json")) as handle:
        expected = json.load(handle)
    traces = read_trace(os.path.join(out_dir, "metric.txt"), 8)
    energy_traces = read_trace(os.path.join(out_dir, "energy.txt"), 4)
    results_path = os.path.join(out_dir, "results.txt")
    if not os.path.exists(results_path):
        print("timing: no results from the simulation", flush=True)
        return 1
    rows = parse_results(results_path)
    failures = 0
    cycles = 0
    profiled = inside_count = 0
    for index, info in enumerate(expected["cases"]):
        case = info["case"]
        name = case["name"]
        want = info["expected"]
        problems = []
        notes = []
        row = rows.get(index)
        if row is None:
            problems.append("no result")
        else:
            cycles += info["cycles"]
            got = {"ok": bool(row["ok"]), "reason": row["reason"], "start": row["start"],
                   "estimate": row["estimate"], "theta1": row["theta1"], "theta2": row["theta2"],
                   "p1": row["p1"]}
            if row["count"] != info["decisions"]:
                problems.append(f"{row['count']} decisions, expected {info['decisions']}")
            elif info["decisions"] and got != want:
                problems.append(f"rtl {got} model {want}")

            # Check the model's decision against the case's intent
            if case["expect"] is not None and want["reason"] != case["expect"]:
                problems.append(f"reason {REASON_NAMES[want['reason']]}, case expects "
                                f"{REASON_NAMES[case['expect']]}")
            first = info["first_path"]
            if case["exact_first"]:
                if want["theta1"] != first or want["theta2"] != (first + info["period"]) & 0xFFFF:
                    problems.append(f"theta1 {want['theta1']} theta2 {want['theta2']}, "
                                    f"first path {first}")
            if case["isi_free"] or case["profile"]:
                early = (first - case["cp"] + info["spread"] - want["start"]) & 0xFFFF
                late = (want["start"] - first) & 0xFFFF
                inside = (early == 0 or early >= 0x8000) and (late == 0 or late >= 0x8000)
                if case["profile"]:
                    profiled += 1
                    inside_count += inside and want["ok"]
                elif not inside:
                    problems.append(f"start {want['start']} outside the ISI-free prefix before "
                                    f"{first}")
            # Compare the path metric position by position
            # Leave out S where the search opened late or was dropped
            searched = info["decisions"] == 1 and not info["late_opening"]
            compared, problem = check_trace(case, info["pidx_base"], expected["num_ant"],
                                            traces.get(index, []),
                                            energy_traces.get(index, []),
                                            info["theta_s"] if searched else None,
                                            info["search_last"], info["clean_from"])
            if problem:
                problems.append(problem)
            elif compared < 600:
                problems.append(f"only {compared} metric pairs compared")
            notes.append(f"{compared} metric pairs" + (", S over both searches" if searched else ""))
            if info["latency_tick"] is not None and row["count"] == 1 == info["decisions"]:
                if row["tick"] != info["latency_tick"]:
                    problems.append(f"decision at tick {row['tick']}, latency rule gives "
                                    f"{info['latency_tick']}")
        status = "pass" if not problems else "FAIL"
        print(f"timing: {name}: {status} {'; '.join(problems + notes)}", flush=True)
        failures += bool(problems)
    if profiled:
        print(f"timing: {inside_count} of {profiled} indoor packets synchronized with the window in "
              f"the ISI-free prefix ({100 * inside_count / profiled:.1f}%), identical in the unit",
              flush=True)
    elapsed = os.path.getmtime(results_path) - expected["generated"]
    print(f"timing: {len(expected['cases']) - failures} passed, {failures} failed; "
          f"{cycles} cycles with {expected['num_ant']} antenna(s) in {elapsed:.1f} s "
          f"({1000 * elapsed / max(cycles, 1):.3f} s per 1,000 cycles, build included)", flush=True)
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["generate", "check"])
    parser.add_argument("out_dir")
    parser.add_argument("--num-ant", type=int, default=1)
    parser.add_argument("--large", action="store_true", help="only the cases of the large build")
    parser.add_argument("--indoor", type=int, default=0, help="add this many indoor packets")
    args = parser.parse_args()
    if args.action == "generate":
        generate(args.out_dir, args.num_ant, LARGE_CASES if args.large else None, args.indoor)
        return 0
    return check(args.out_dir)


if __name__ == "__main__":
    sys.exit(main())
