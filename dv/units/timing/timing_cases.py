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

CASE_WORDS = 30
DECISION_WORDS = 6
MAX_DECISIONS = 2
RESET_CYCLES = 3
NEVER = 0x7FFFFFFF
FALL_DELAY = 16
DETECTOR_DELAY = 64
CORR_PAIRS = air.FFT_N // 2
FALL_LAG = 9
PIDX_MOD = 1 << 15
ORIGIN_PAIRS_BEFORE_FALL = 128
REASON_NAMES = ["ok", "late", "no path", "polarity", "weak"]
LATENCY_ENERGY = 32
LATENCY_CHECK = 24
LATENCY_LAMBDA = 12
LATENCY_SUM = 20
POSITIONS_FREE = 1 << 4
SIDX_MOD = 1 << 16
PREAMBLE_SHORT = air.SHORT_LEN * air.SHORT_REPEATS
PERIOD = air.CP_SHORT + air.FFT_N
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
    tail: int = 256
    second_at: object = None
    abort_on: tuple = None
    reopen_on: tuple = None
    refall_after: int = None
    compare_positions: bool = True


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

# Reopen searches over the previous search's positions
#
# A search aborted before any LS1 position has its check position at theta_s + P. The reopening
# cycles run from the one where the metric stream presents it to three cycles later, because no
# latency is stated for the stages behind the stream. The new packet's plateau falls in that cycle.
CASES += [Case(f"abort_reopen_on_old_check_{k}", paths=[(0, 0.7), (5, 1.0)], nc=16, abort_after=20,
               reopen_on=("metric", "theta_s", PERIOD + 2 * k), second_at="natural") for k in range(4)]

# Abort while the energy stream is inside the old LS2 window and reopen in the next cycle. The new
# packet starts at sample 2560, past every sample the first search reads, so the fall comes early
# and the new search waits for its window. The cases after these place it the same way.
CASES += [Case(f"abort_in_old_ls2_reopen_at_once_{name}", paths=[(0, 0.7), (5, 1.0)], nc=16,
               abort_on=("energy", "theta1", PERIOD + offset), reopen_after=1, second_at=2560)
          for name, offset in (("first", -16), ("middle", 0), ("last", 16))]

# Fall again in the cycle of dec_valid, where the unit is idle, and in the cycle after it
CASES += [
    Case("refall_in_decision_cycle", paths=[(0, 0.7), (5, 1.0)], nc=16, refall_after=0, second_at=2560),
    Case("refall_after_decision", paths=[(0, 0.7), (5, 1.0)], nc=16, refall_after=1, second_at=2560),
]

# Fall again as the stream meets the decided search's theta_s + P after the 16-bit positions wrap.
# The run is long, so it covers one cycle, two after the metric stream presents the position.
CASES += [Case("refall_on_wrapped_old_check", paths=[(0, 0.7), (5, 1.0)], nc=16,
               reopen_on=("metric", "theta_s", PERIOD + 4 + SIDX_MOD), second_at="natural")]

# Open after the whole LS1 window has passed, while the streams present theta_s + P - tol .. + tol
CASES += [Case(f"fall_late_{k}", nc=8, fall_late=k, expect=REASON_LATE, compare_positions=False)
          for k in (288, 291, 296, 301)]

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


def fields_of(decision, base_sidx):
    """The model's decision with its positions as 16-bit sample indices of the unit."""
    fields = {"ok": decision.ok, "reason": decision.reason}
    for name in ("start", "estimate", "theta1", "theta2", "p1"):
        fields[name] = (base_sidx + getattr(decision, name)) % SIDX_MOD
    return fields


def first_theta_s(case):
    """First LS1 position of the first search, by the placement of its fall."""
    return case.lead + PREAMBLE_SHORT + FALL_DELAY + settings_of(case).search_offset


def stream_entry(stream, position, nc):
    """Entry in which a gap-free stream presents a position, by the latency table."""
    pair = position // 2 + CORR_PAIRS
    if stream == "metric":
        return pair + LATENCY_LAMBDA
    return pair + nc // 2 + LATENCY_SUM


def second_start(case):
    """First sample of the second packet, or None where the case has one packet."""
    if case.second_at != "natural":
        return case.second_at

    # Place the second packet so that its plateau falls in the reopening cycle
    stream, anchor, offset = case.reopen_on
    assert anchor == "theta_s" and case.gap_rate == 0
    entry = stream_entry(stream, first_theta_s(case) + offset, case.nc)
    return 2 * (entry - FALL_LAG) - DETECTOR_DELAY - FALL_DELAY - PREAMBLE_SHORT


def decision_tick(pair_entries, settings, theta1, p1):
    """Entry of dec_valid by the latency rule, from absolute theta1 and p1."""
    pair_energy = (theta1 + settings.period + settings.tol) // 2 + settings.nc // 2 + CORR_PAIRS
    pair_check = (p1 + settings.period) // 2 + CORR_PAIRS
    return max(pair_entries[pair_energy] + LATENCY_ENERGY, pair_entries[pair_check] + LATENCY_CHECK)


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
                          lead=case.lead, tail=case.tail)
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

    # Cut the first packet where the second begins
    start = second_start(case)
    if start is not None:
        second = air.transmit(TABLES, num_data=2, cp=case.cp, seed="timing/second/" + case.name,
                              tail=case.tail)
        padding = np.zeros(max(0, start - len(samples)), complex)
        samples = np.concatenate([samples[:start], padding, second.samples])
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
    assert len(words) < NEVER

    # Place the plateau fall just after the short section
    fall_index = packet.ls1_start + FALL_DELAY
    theta_s = fall_index + settings.search_offset
    fall_entry = pair_entries[(fall_index + DETECTOR_DELAY) // 2] + FALL_LAG
    if case.fall_late is not None:
        fall_entry = pair_entries[theta_s // 2 + CORR_PAIRS + case.fall_late] + FALL_LAG
    first = timing.fine_timing(capture, TABLES.long_coef, fall_index, settings)

    # Time the abort and the second fall by cycles or by the positions the streams present
    anchors = {"theta_s": theta_s, "theta1": first.theta1}

    def entry_on(spec):
        stream, anchor, offset = spec
        assert case.gap_rate == 0
        return stream_entry(stream, anchors[anchor] + offset, settings.nc)

    fall2_entry = abort_entry = reset_entry = NEVER
    if case.abort_after is not None:
        abort_entry = fall_entry + case.abort_after
    if case.abort_on is not None:
        abort_entry = entry_on(case.abort_on)
    if abort_entry != NEVER:
        fall2_entry = abort_entry + case.reopen_after
    if case.reopen_on is not None:
        fall2_entry = entry_on(case.reopen_on)
    if case.refall_after is not None:
        fall2_entry = decision_tick(pair_entries, settings, first.theta1, first.p1) + case.refall_after
    if case.reset_after is not None:
        reset_entry = fall_entry + case.reset_after

    # Aim the second fall at the second packet, or shift it from the first
    second = second_start(case)
    fall2_index = fall_index + case.reopen_shift
    if second is not None:
        fall2_index = second + PREAMBLE_SHORT + FALL_DELAY
    searches = [(fall_index, fall_entry, packet.ls1_body)]
    if fall2_entry != NEVER:
        body = packet.ls1_body if second is None else second + PREAMBLE_SHORT + case.cp
        searches.append((fall2_index, fall2_entry, body))

    # Keep the searches that decide, every one unless the first was dropped
    deciding = searches if abort_entry == NEVER else searches[-1:]
    if case.expect is None and not case.profile:
        deciding = []
    last_fall = searches[-1][0]
    first_delay, spread = path_span(case)

    # Decide a late opening by the pair that completed the fall, as one sample with a hold of one
    def late_of(fall, entry):
        return opening_late(2 * completing_pair(pair_entries, entry), 1, fall + settings.search_offset)

    # Place the origin well before the window, or a given number of pairs before the window start
    pidx_base = case.pidx_base
    origin = (fall_index >> 1) - ORIGIN_PAIRS_BEFORE_FALL
    if case.origin_before is not None:
        start = timing.fine_timing(capture, TABLES.long_coef, last_fall, settings).start
        origin = (start >> 1) - case.origin_before
        if case.start_pair_at is not None:
            pidx_base = (case.start_pair_at - (start >> 1)) % PIDX_MOD
    base_sidx = 2 * pidx_base

    # Ask the model for each decision and the cycle the latency rule gives it
    expected = []
    decision_table = []
    searched = []
    latency_ticks = []
    first_paths = []
    for fall, entry, body in deciding:
        late = late_of(fall, entry)
        decision = timing.fine_timing(capture, TABLES.long_coef, fall, settings, late=late,
                                      origin=origin)
        fields = fields_of(decision, base_sidx)
        expected.append(fields)
        flags = (int(decision.ok) << 3) | decision.reason
        if not case.compare_positions:
            flags |= POSITIONS_FREE
        decision_table += [flags] + [fields[name] for name in ("start", "estimate", "theta1", "theta2", "p1")]
        if not late and case.compare_positions:
            searched.append((fall + settings.search_offset, decision.theta1 + period + settings.tol))
        tick = decision_tick(pair_entries, settings, decision.theta1, decision.p1)
        latency_ticks.append(tick if case.gap_rate == 0 and tick > entry else None)
        first_paths.append((base_sidx + body + first_delay) % SIDX_MOD)
    decision_table += [0] * (DECISION_WORDS * (MAX_DECISIONS - len(deciding)))

    # Name the positions the streams should present at the abort and the second fall
    def target_of(spec):
        if spec is None:
            return None
        stream, anchor, offset = spec
        return [stream, (base_sidx + anchors[anchor] + offset) % SIDX_MOD]

    table = [first_entry, len(words), pidx_base & 0x7FFF, fall_entry, fall2_entry,
             abort_entry, reset_entry, (base_sidx + fall_index) % SIDX_MOD,
             (case.pkt << 1) | int(settings.cp_long), settings.nc, settings.backoff,
             settings.search_offset & 0xFFF, settings.search_len, settings.tol, settings.ls2_peak_frac,
             (base_sidx + fall2_index) % SIDX_MOD, (pidx_base + origin) % PIDX_MOD,
             len(deciding)] + decision_table
    assert len(table) == CASE_WORDS
    info = {
        "case": asdict(case),
        "pidx_base": pidx_base,
        "expected": expected,
        "first_paths": first_paths,
        "spread": spread,
        "period": period,
        "decisions": len(deciding),
        "searched": searched,
        "clean_from": 0 if reset_entry == NEVER else 2 * (reset_entry + RESET_CYCLES),
        "latency_ticks": latency_ticks,
        "abort_target": target_of(case.abort_on),
        "reopen_target": target_of(case.reopen_on),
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
        models = [f"model {REASON_NAMES[want['reason']]} theta1 {want['theta1']} theta2 {want['theta2']}"
                  f" start {want['start']}" for want in info["expected"]]
        print(f"timing: {case.name}: {len(words)} cycles, {'; '.join(models) or 'no decision'}", flush=True)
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
    """Each case's summary line, with its decisions in order."""
    rows = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) < 4 or parts[0] != "case" or len(parts) % 2:
                raise ValueError(f"unparsed result line: {line.strip()}")
            index = int(parts[1])
            if parts[2] == "decision":
                values = dict(zip(parts[4::2], (int(v) for v in parts[5::2])))
                rows[index]["decisions"].append(values)
            else:
                rows[index] = dict(zip(parts[2::2], (int(v) for v in parts[3::2])))
                rows[index]["decisions"] = []
    return rows


def read_trace(path, fields):
    """Traced pairs per case, leaving out pairs whose window still held unknown samples."""
    traces = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) != fields:
                raise ValueError(f"unparsed trace line: {line.strip()}")
            if any("x" in part or "z" in part for part in parts[3:]):
                continue
            values = [int(part) for part in parts]
            traces.setdefault(values[0], []).append(values[1:])
    return traces


def unwrap(rows, base):
    """Absolute position of each traced pair, counting 16-bit wraps by the cycles between rows.

    The stream starts with the pairs before the first sample, whose positions are negative.
    A stream moves at most one pair a cycle, so the cycles between two rows bound the step.
    """
    position = None
    for tick, pidx, *values in rows:
        index = (2 * pidx - base) % SIDX_MOD
        if position is None:
            position = index - SIDX_MOD if index >= SIDX_MOD // 2 else index
        else:
            step = (index - position) % SIDX_MOD
            step += SIDX_MOD * ((2 * (tick - last_tick) - step) // SIDX_MOD)
            position += step
        last_tick = tick
        yield position, values


def check_trace(case, pidx_base, num_ant, rows, energy_rows, searched, clean_from):
    """Compare every traced lambda, antenna 0 correlation and searched S with the model."""
    _, capture = make_capture(Case(**{**case, "paths": [tuple(p) for p in case["paths"]]}), num_ant)
    fr_re, fr_im, lam = metrics(capture, TABLES.long_coef)
    base = 2 * pidx_base
    nc = case["nc"]

    # Compare S over both searches of each search that opened in time
    energy_compared = 0
    wanted = {theta for first, last in searched for theta in range(first, last + 1)}
    for position, (sum_even, sum_odd) in unwrap(energy_rows, base):
        for offset, got in ((0, sum_even), (1, sum_odd)):
            theta = position + offset
            if theta in wanted:
                want = int(np.sum(lam[theta:theta + nc]))
                if got != want:
                    return 0, f"S at position {theta}: rtl {got} model {want}"
                energy_compared += 1
    if energy_compared < len(wanted):
        return 0, f"only {energy_compared} S values compared of {len(wanted)}"

    compared = 0
    for position, values in unwrap(rows, base):
        if position + 1 >= len(lam) or position < max(clean_from, 0):
            continue
        want = [lam[position], lam[position + 1], fr_re[0, position], fr_im[0, position],
                fr_re[0, position + 1], fr_im[0, position + 1]]
        want = [int(w) for w in want]
        if list(values) != want:
            return compared, f"metric at position {position}: rtl {list(values)} model {want}"
        compared += 1
    return compared, None


def stream_problems(name, target, metric, energy):
    """Check that a stream presented the targeted position's pair when the event came."""
    if target is None:
        return []
    stream, position = target
    pair = metric if stream == "metric" else energy
    if pair < 0:
        return [f"{stream} stream idle at the {name}, case expects position {position}"]
    if (2 * pair) % SIDX_MOD != position & ~1:
        return [f"{stream} stream at position {2 * pair} at the {name}, case expects {position}"]
    return []


def check_decisions(info, row):
    """Compare the unit's decisions with the model and the case's own expectations."""
    case = info["case"]
    problems = []
    notes = []
    got_all = row["decisions"]
    count_ok = row["count"] == info["decisions"]
    if not count_ok:
        problems.append(f"{row['count']} decisions, expected {info['decisions']}")
    for k, want in enumerate(info["expected"]):
        label = f"decision {k}: " if info["decisions"] > 1 else ""
        if k < len(got_all) and count_ok:
            got_row = got_all[k]
            got = {"ok": bool(got_row["ok"]), "reason": got_row["reason"]}
            compared = {"ok": want["ok"], "reason": want["reason"]}
            if case["compare_positions"]:
                for name in ("start", "estimate", "theta1", "theta2", "p1"):
                    got[name] = got_row[name]
                    compared[name] = want[name]
            if got != compared:
                problems.append(f"{label}rtl {got} model {compared}")
            tick = info["latency_ticks"][k]
            if not case["compare_positions"]:
                notes.append(f"{label}positions and tick {got_row['tick']} not compared, the search "
                             f"opened after its windows had passed")
            elif tick is not None and got_row["tick"] != tick:
                problems.append(f"{label}decision at tick {got_row['tick']}, latency rule gives {tick}")
            elif tick is None and case["gap_rate"] == 0:
                notes.append(f"{label}tick {got_row['tick']} not checked, the search opened after the "
                             f"cycle the latency rule gives")

        # Check the model's decision against the case's intent
        if case["expect"] is not None and want["reason"] != case["expect"]:
            problems.append(f"{label}reason {REASON_NAMES[want['reason']]}, case expects "
                            f"{REASON_NAMES[case['expect']]}")
        first = info["first_paths"][k]
        if case["exact_first"]:
            if want["theta1"] != first or want["theta2"] != (first + info["period"]) % SIDX_MOD:
                problems.append(f"{label}theta1 {want['theta1']} theta2 {want['theta2']}, "
                                f"first path {first}")
        if case["isi_free"]:
            if not inside_prefix(want["start"], first, case["cp"], info["spread"]):
                problems.append(f"{label}start {want['start']} outside the ISI-free prefix before {first}")
    return problems, notes


def inside_prefix(start, first, cp, spread):
    """Whether a window start lies in the ISI-free prefix before the first path, modulo 2^16."""
    early = (first - cp + spread - start) % SIDX_MOD
    late = (start - first) % SIDX_MOD
    return (early == 0 or early >= 0x8000) and (late == 0 or late >= 0x8000)


def indoor_inside(info):
    """Whether an indoor packet synchronized with its window in the ISI-free prefix."""
    want = info["expected"][0]
    return want["ok"] and inside_prefix(want["start"], info["first_paths"][0], info["case"]["cp"], info["spread"])


def check(out_dir):
    """Compare the unit's decisions with the model and apply the cases' own expectations."""
    with open(os.path.join(out_dir, "expected.json")) as handle:
        expected = json.load(handle)
    traces = read_trace(os.path.join(out_dir, "metric.txt"), 9)
    energy_traces = read_trace(os.path.join(out_dir, "energy.txt"), 5)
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
        problems = []
        notes = []
        row = rows.get(index)
        if row is None:
            problems.append("no result")
        else:
            cycles += info["cycles"]
            found, remarks = check_decisions(info, row)
            problems += found
            notes += remarks
            problems += stream_problems("abort", info["abort_target"], row["abort_metric"],
                                        row["abort_energy"])
            problems += stream_problems("second fall", info["reopen_target"], row["reopen_metric"],
                                        row["reopen_energy"])
            if case["profile"]:
                profiled += 1
                inside_count += bool(indoor_inside(info))

            # Compare the path metric position by position, and S where the model gives it
            compared, problem = check_trace(case, info["pidx_base"], expected["num_ant"],
                                            traces.get(index, []), energy_traces.get(index, []),
                                            info["searched"], info["clean_from"])
            if problem:
                problems.append(problem)
            elif compared < 600:
                problems.append(f"only {compared} metric pairs compared")
            notes.append(f"{compared} metric pairs")
            if len(info["searched"]) == 1:
                notes.append("S over both searches")
            elif info["searched"]:
                notes.append(f"S over both searches of {len(info['searched'])} decisions")
            elif info["decisions"] == 0:
                notes.append("S not compared, no search decided")
            else:
                notes.append("S not compared, the search opened after its deadline")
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
    parser.add_argument("--only", nargs="+", help="only the cases of these names")
    args = parser.parse_args()
    if args.action == "generate":
        names = args.only or (LARGE_CASES if args.large else None)
        generate(args.out_dir, args.num_ant, names, args.indoor)
        return 0
    return check(args.out_dir)


if __name__ == "__main__":
    sys.exit(main())
