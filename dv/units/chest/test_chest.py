"""Bin store and channel estimator tests against the reference model."""

import os
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge, Timer

from ck_model import bin_store, chest, fft
from ck_model.chest import ChestSettings

SMOOTH_SETS = chest.reset_taps().shape[0]

KIND_LS1, KIND_LS2, KIND_DATA = 0, 1, 2
SYMBOL_CYCLES = {0: 288, 1: 320}
FFT_N = 512
PAIRS = FFT_N // 2
USED_HALF = chest.USED_HALF
PASS_PAIRS = USED_HALF + 1
FIRST_PAIR = PAIRS - USED_HALF // 2

# Latencies stated in the channel estimator's timing table, from sym_ready
FIRST_RAW_WRITE = 5
LAST_RAW_WRITE = 205
FIRST_FINAL_WRITE = 23
LAST_FINAL_WRITE = 223
DONE_AT = 224
CORR_AT = 238
ALPHA_AT = 235
SYM_READY_AFTER_LAST = 2
PILOTS_WITHIN = 17


def log(message):
    print(f"test_chest: {message}", flush=True)


@dataclass
class Symbol:
    kind: int
    index: int
    pkt: int
    y_re: np.ndarray
    y_im: np.ndarray
    exp: int
    ovf: int
    last_cycle: int = -1
    reset_before: int = 0
    reset_cycle: int = -1


@dataclass
class Scenario:
    num_ant: int
    long_qpsk: np.ndarray
    pilot_table: list
    settings: list
    symbols: list = field(default_factory=list)
    gaps: list = field(default_factory=list)

    @property
    def pilot_mask(self):
        mask = np.zeros(FFT_N, np.int64)
        for n, _ in self.pilot_table:
            mask[n] = 1
        return mask


def pass_bins():
    """Signed bins of the pass, two per pair, in the order they are read."""
    return [2 * c - USED_HALF + e for c in range(PASS_PAIRS) for e in range(2)]


def pass_pairs():
    return [(FIRST_PAIR + c) % PAIRS for c in range(PASS_PAIRS)]


def fft_order():
    """Pair numbers k in the order the FFT delivers them."""
    return [int(k) for k in fft.bitrev(np.arange(PAIRS), 8)]


def pilot_copies(y_re, y_im, pilot_mask, pilot_table):
    """Pilots of one symbol in the bin store's copy order: (entry, per-antenna (re, im))."""
    bins = [n for n, _ in pilot_table]
    out = []
    for entry in bin_store.pilot_order(pilot_mask, bins):
        n = bins[entry]
        out.append((entry, [(int(y_re[a][n]), int(y_im[a][n])) for a in range(len(y_re))]))
    return out


class Estimate:
    """Reference model result of one packet, indexed by antenna and signed bin."""

    def __init__(self, scenario, setting, ls1, ls2):
        settings = ChestSettings(smooth_en=setting["smooth_en"], smooth_taps=np.asarray(setting["taps"]),
                                 cp_long=setting["cp_long"], smooth_thr=tuple(setting["thr"]))
        mask = (1 << scenario.num_ant) - 1
        result = chest.estimate(ls1.y_re, ls1.y_im, ls2.y_re, ls2.y_im, scenario.long_qpsk, settings, mask)
        self.result = result
        self.alpha = int(result.alpha)
        self.theta = int(result.theta)
        self.delta = int(result.delta)
        self.smooth_set = int(result.smooth_set)
        bins = pass_bins()
        self.raw = [{k: (int(result.raw_re[a, k % FFT_N]), int(result.raw_im[a, k % FFT_N])) for k in bins}
                    for a in range(scenario.num_ant)]
        self.final = [{k: (int(result.h_re[a, k % FFT_N]), int(result.h_im[a, k % FFT_N])) for k in bins}
                      for a in range(scenario.num_ant)]
        for a in range(scenario.num_ant):
            for k in (0, USED_HALF + 1):
                self.raw[a][k] = self.final[a][k] = (0, 0)

    def pilot_estimates(self, pilot_table):
        """Pilot estimates in write order (ascending signed bin) as (entry, per-antenna values)."""
        entry_of = {n: j for j, (n, _) in enumerate(pilot_table)}
        out = []
        for k in pass_bins():
            n = k % FFT_N
            if k not in (0, USED_HALF + 1) and n in entry_of:
                out.append((entry_of[n], [self.final[a][k] for a in range(len(self.final))]))
        return out


def float_estimate(long_qpsk, ls1, ls2, taps, remove_slope=True):
    """Floating-point least squares, average and smoothing between slope removal and restore.

    taps is one window set, one row per half-width. Past the half-width a
    window continues on the side away from the nearer cut alone.
    """
    codes = np.asarray(long_qpsk)
    conj_sign = (1 - 2 * (codes & 1)) - 1j * (1 - 2 * ((codes >> 1) & 1))
    raw = (ls1.y_re + 1j * ls1.y_im) * conj_sign / 2
    average = (2 * raw - (ls2.y_re + 1j * ls2.y_im) * conj_sign) / 4
    used = chest.used_bins()
    adjacent = used[:-1][used[:-1] + 1 == used[1:]]
    total = np.sum(raw[:, (adjacent + 1) % FFT_N] * np.conj(raw[:, adjacent % FFT_N]))
    alpha = np.angle(total) / (2 * np.pi) if remove_slope else 0.0
    rotation = np.exp(-2j * np.pi * alpha * used)
    flat = average[:, used % FFT_N] * rotation
    widths = chest.half_width(used)
    weights = np.asarray(taps, float) / chest.TAP_ONE
    out = np.zeros_like(average)
    for index, (k, h) in enumerate(zip(used, widths)):
        total = weights[h, 0] * flat[:, index]
        for j in range(1, h + 1):
            total = total + weights[h, j] * (flat[:, index - j] + flat[:, index + j])
        step = -1 if tail_down(k) else 1
        for j in range(h + 1, chest.SMOOTH_HALF + 1):
            total = total + weights[h, j] * flat[:, index + step * j]
        out[:, k % FFT_N] = total / rotation[index]
    return out


def tail_down(k):
    """A cut window continues downward when the upper cut is nearer."""
    below, above = (k + USED_HALF, -1 - k) if k < 0 else (k - 1, USED_HALF - k)
    return above < below


def default_taps():
    """Raised-cosine windows, narrower in each later set, one-sided past the half-width."""
    taps = np.zeros((SMOOTH_SETS, chest.SMOOTH_HALF + 1, chest.SMOOTH_HALF + 1), np.int64)
    for s in range(SMOOTH_SETS):
        reach = chest.SMOOTH_HALF - 2 * s
        for h in range(chest.SMOOTH_HALF + 1):
            weights = np.array([np.cos(np.pi * j / (2 * (reach + 1))) ** 2 if j <= reach else 0.0
                                for j in range(chest.SMOOTH_HALF + 1)])
            count = np.array([1] + [2 if j <= h else 1 for j in range(1, chest.SMOOTH_HALF + 1)])
            taps[s, h] = np.round(weights * chest.TAP_ONE / np.sum(count * weights))
            taps[s, h, 0] += chest.TAP_ONE - np.sum(count * taps[s, h])
    return taps


def pilot_table_with_collisions():
    """Sixteen pilots, with an FFT pair (60, 316) and a natural pair (100, 101) both pilots."""
    signed = [-196, -170, -140, -110, -80, -50, -20, -4, 12, 40, 60, 100, 101, 130, 160, 190]
    table = [(k % FFT_N, (3 * j) % 4) for j, k in enumerate(signed)]
    rng = np.random.default_rng(7)
    order = rng.permutation(len(table))
    return [table[i] for i in order]


def channel(delays, gains):
    n = np.arange(FFT_N)
    response = np.zeros(FFT_N, complex)
    for delay, gain in zip(delays, gains):
        response += gain * np.exp(-2j * np.pi * n * delay / FFT_N)
    return response


def qpsk_points(codes):
    codes = np.asarray(codes)
    return ((1 - 2 * (codes & 1)) + 1j * (1 - 2 * ((codes >> 1) & 1))) / np.sqrt(2)


def quantize(values):
    re = np.clip(np.round(values.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(values.imag), -32768, 32767).astype(np.int64)
    return re, im


def packet_symbols(rng, scenario, pkt, responses, amplitude, noise, theta_turns, num_data):
    """LS1, LS2 (negated and turned by theta) and data symbols of one packet."""
    x = qpsk_points(scenario.long_qpsk)
    shape = (scenario.num_ant, FFT_N)
    exp = int(rng.integers(0, 16))

    def noisy(values):
        return values + noise * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))

    h = np.array(responses)
    ls1 = noisy(amplitude * h * x)
    ls2 = noisy(-amplitude * h * x * np.exp(2j * np.pi * theta_turns))
    symbols = [Symbol(KIND_LS1, 0, pkt, *quantize(ls1), exp, 0),
               Symbol(KIND_LS2, 0, pkt, *quantize(ls2), exp, 1)]
    for index in range(num_data):
        data = qpsk_points(rng.integers(0, 4, FFT_N))
        values = noisy(amplitude * h * data)
        symbols.append(Symbol(KIND_DATA, index, pkt, *quantize(values), exp, int(rng.integers(0, 2))))
    return symbols


def write_inputs(directory, scenario):
    """Write the tables and the FFT output stream for the testbench."""
    lines = []
    for setting in scenario.settings:
        lines.append(f"{setting['cp_long']} {setting['smooth_en']} " + " ".join(str(int(v)) for v in setting["thr"]))
        lines.append(" ".join(str(int(v)) for v in np.asarray(setting['taps']).ravel()))
    lines.append(" ".join(str(int(v)) for v in scenario.long_qpsk))
    lines.append(" ".join(str(int(v)) for v in scenario.pilot_mask))
    lines.append(" ".join(f"{n} {q}" for n, q in scenario.pilot_table))
    Path(directory, "tables.txt").write_text("\n".join(lines) + "\n")

    words = [0] * 8
    cycle = 8
    for symbol, gap in zip(scenario.symbols, scenario.gaps):
        words += [0] * (gap - symbol.reset_before) + [1 << 285] * symbol.reset_before
        symbol.reset_cycle = cycle + gap - symbol.reset_before if symbol.reset_before else -1
        cycle += gap
        for i, k in enumerate(fft_order()):
            word = 0
            for a in range(scenario.num_ant):
                for e in range(2):
                    n = k + 256 * e
                    re = int(symbol.y_re[a][n]) & 0xFFFF
                    im = int(symbol.y_im[a][n]) & 0xFFFF
                    word |= (re | (im << 16)) << (a * 64 + e * 32)
            word |= k << 256
            word |= 1 << 264
            word |= int(i == 0) << 265
            word |= int(i == PAIRS - 1) << 266
            word |= symbol.kind << 267
            word |= symbol.pkt << 269
            word |= symbol.index << 270
            word |= symbol.exp << 280
            word |= symbol.ovf << 284
            words.append(word)
        symbol.last_cycle = cycle + PAIRS - 1
        cycle += PAIRS
    words += [0] * 700
    Path(directory, "stream.hex").write_text("".join(f"{w:072x}\n" for w in words))
    return len(words)


def read_rows(directory, name):
    path = Path(directory, name)
    if not path.exists():
        raise AssertionError(f"{name} was not written")
    return [[int(v) for v in line.split()] for line in path.read_text().splitlines() if line.strip()]


def read_write_rows(directory, num_ant):
    rows = []
    for line in Path(directory, "wr.txt").read_text().splitlines():
        values = line.split()
        cycle, addr, final = int(values[0]), int(values[1]), int(values[2])
        words = []
        for a in range(num_ant):
            word = int(values[3 + a], 16)
            lanes = []
            for e in range(2):
                lanes.append((wrap_int(word >> (32 * e), 16), wrap_int(word >> (32 * e + 16), 16)))
            words.append(lanes)
        rows.append((cycle, addr, final, words))
    return rows


def num_antennas(dut):
    try:
        return int(dut.NUM_ANT.value)
    except AttributeError:
        return int(os.environ.get("CHEST_NUM_ANT", "1"))


async def run_stream(dut, directory, scenario):
    cycles = write_inputs(directory, scenario)
    log(f"playing {cycles} cycles, {len(scenario.symbols)} symbols, {scenario.num_ant} antennas")
    dut.start.value = 0
    await Timer(1, "ns")
    dut.start.value = 1
    await RisingEdge(dut.done)
    dut.start.value = 0
    await Timer(1, "ns")


class Checker:
    def __init__(self, name):
        self.name = name
        self.failures = []
        self.checks = 0

    def expect(self, condition, message):
        self.checks += 1
        if not condition:
            self.failures.append(message)
            if len(self.failures) <= 12:
                log(f"{self.name}: MISMATCH {message}")

    def finish(self):
        log(f"{self.name}: {self.checks} checks, {len(self.failures)} failed")
        assert not self.failures, f"{self.name}: {len(self.failures)} mismatches, first: {self.failures[0]}"
        assert self.checks > 0, f"{self.name}: nothing was checked"


def check_bin_store(check, directory, scenario):
    """Symbol reports, data read back in natural order and pilot copies."""
    sym_rows = read_rows(directory, "sym.txt")
    check.expect(len(sym_rows) == len(scenario.symbols),
                 f"{len(sym_rows)} sym_ready for {len(scenario.symbols)} symbols")
    since_reset = 0
    for number, (row, symbol) in enumerate(zip(sym_rows, scenario.symbols)):
        cycle, slot, pkt, kind, index, exp, ovf = row
        since_reset = 0 if symbol.reset_before else since_reset
        check.expect(cycle == symbol.last_cycle + SYM_READY_AFTER_LAST,
                     f"symbol {number} ready at {cycle}, last pair at {symbol.last_cycle}")
        check.expect(slot == since_reset % 2, f"symbol {number} in slot {slot}")
        since_reset += 1
        check.expect((pkt, kind, index, exp, ovf) == (symbol.pkt, symbol.kind, symbol.index, symbol.exp,
                                                      symbol.ovf), f"symbol {number} reported {row[2:]}")
    log(f"bin store: {len(sym_rows)} symbol reports checked")

    eq_rows = read_rows(directory, "eq.txt")
    data_symbols = {(s.pkt << 12) + s.index: s for s in scenario.symbols if s.kind == KIND_DATA}
    seen = {key: 0 for key in data_symbols}
    for row in eq_rows:
        key, pair = row[0], row[1]
        symbol = data_symbols.get(key)
        check.expect(symbol is not None, f"read of unknown data symbol {key}")
        if symbol is None:
            continue
        seen[key] += 1
        values = row[2:]
        for a in range(scenario.num_ant):
            for e in range(2):
                n = 2 * pair + e
                got = (values[4 * a + 2 * e], values[4 * a + 2 * e + 1])
                want = (int(symbol.y_re[a][n]), int(symbol.y_im[a][n]))
                check.expect(got == want, f"data {key} antenna {a} bin {n}: {got} != {want}")
    for key, count in seen.items():
        check.expect(count == PAIRS, f"data symbol {key}: {count} pairs read")
    log(f"bin store: {len(eq_rows)} natural pairs read back")

    pil_rows = read_rows(directory, "pil.txt")
    expected = []
    for symbol in scenario.symbols:
        for entry, values in pilot_copies(symbol.y_re, symbol.y_im, scenario.pilot_mask,
                                             scenario.pilot_table):
            expected.append((symbol, entry, values))
    check.expect(len(pil_rows) == len(expected), f"{len(pil_rows)} pilot copies for {len(expected)}")
    ready = {id(s): row[0] for s, row in zip(scenario.symbols, sym_rows)}
    for row, (symbol, entry, values) in zip(pil_rows, expected):
        cycle, index, pkt, kind, tag_index = row[:5]
        got = [(row[5 + 2 * a], row[6 + 2 * a]) for a in range(scenario.num_ant)]
        check.expect((index, pkt, kind, tag_index) == (entry, symbol.pkt, symbol.kind, symbol.index),
                     f"pilot entry {index} tag {row[2:5]}, want {entry}")
        check.expect(got == values, f"pilot {entry} data {got} != {values}")
        check.expect(cycle <= ready.get(id(symbol), 0) + PILOTS_WITHIN,
                     f"pilot {entry} left at {cycle}, symbol ready at {ready.get(id(symbol))}")
    log(f"bin store: {len(pil_rows)} pilot copies checked")
    return sym_rows


def packets_of(scenario):
    """Packets whose LS1 is followed by their LS2, as (position, LS1, LS2)."""
    packets = []
    for i, symbol in enumerate(scenario.symbols[:-1]):
        following = scenario.symbols[i + 1]
        if symbol.kind == KIND_LS1 and following.kind == KIND_LS2 and following.pkt == symbol.pkt:
            packets.append((i, symbol, following))
    return packets


def check_chest(check, directory, scenario, sym_rows):
    """Raw and final channel words, angles, correction, pilot estimates and the read port."""
    write_rows = read_write_rows(directory, scenario.num_ant)
    angle_rows = read_rows(directory, "angle.txt")
    corr_rows = read_rows(directory, "corr.txt")
    done_rows = read_rows(directory, "done.txt")
    pilh_rows = read_rows(directory, "pilh.txt")
    ch_rows = read_rows(directory, "ch.txt")
    pairs = pass_pairs()
    models = []
    resets = [s.reset_cycle for s in scenario.symbols if s.reset_before]
    complete = 0
    pilh_at = 0
    for number, (position, ls1, ls2) in enumerate(packets_of(scenario)):
        setting = scenario.settings[ls1.pkt]
        model = Estimate(scenario, setting, ls1, ls2)
        models.append(model)
        ls1_ready = sym_rows[position][0]
        ls2_ready = sym_rows[position + 1][0]
        abort = min([r for r in resets if r > ls1_ready] + [1 << 30])
        aborted = abort <= ls2_ready + CORR_AT
        complete += 0 if aborted else 1
        log(f"packet {number}: alpha {model.alpha}, theta {model.theta}, delta {model.delta}"
            + (f", reset {abort - ls2_ready} cycles into the LS2 pass" if aborted else ""))

        raw_rows = [r for r in write_rows if ls1_ready < r[0] <= ls1_ready + LAST_RAW_WRITE and not r[2]]
        final_rows = [r for r in write_rows
                      if ls2_ready < r[0] <= min(ls2_ready + LAST_FINAL_WRITE, abort) and r[2]]
        if aborted:
            written = len(final_rows)
            check.expect(0 < written < PASS_PAIRS, f"packet {number}: {written} final writes before reset")
            check.expect(not [r for r in write_rows if abort < r[0] <= abort + 30],
                         f"packet {number}: channel written after reset")
        for label, rows, values, first, last in (
                ("raw", raw_rows, model.raw, FIRST_RAW_WRITE, LAST_RAW_WRITE),
                ("final", final_rows, model.final, FIRST_FINAL_WRITE, LAST_FINAL_WRITE)):
            if label == "final" and aborted:
                pass
            else:
                check.expect(len(rows) == PASS_PAIRS, f"packet {number}: {len(rows)} {label} writes")
            if rows and not (label == "final" and aborted):
                start = ls1_ready if label == "raw" else ls2_ready
                check.expect(rows[0][0] - start == first and rows[-1][0] - start == last,
                             f"packet {number}: {label} writes from {rows[0][0] - start} to {rows[-1][0] - start}")
            for c, (cycle, addr, _, words) in enumerate(rows):
                check.expect(addr == pairs[c], f"packet {number}: {label} write {c} at pair {addr}")
                for a in range(scenario.num_ant):
                    for e in range(2):
                        k = 2 * c - USED_HALF + e
                        check.expect(words[a][e] == values[a][k],
                                     f"packet {number} {label} antenna {a} bin {k}: {words[a][e]} != {values[a][k]}")

        angles = [r for r in angle_rows if ls1_ready < r[0] <= min(ls2_ready + CORR_AT, abort)]
        check.expect(len(angles) == (1 if aborted else 2), f"packet {number}: {len(angles)} angles")
        if angles:
            check.expect(angles[0][0] - ls1_ready == ALPHA_AT - 1, f"alpha after {angles[0][0] - ls1_ready}")
            check.expect(wrap_int(angles[0][2], 16) == model.alpha, f"alpha {angles[0][2]} != {model.alpha}")
        if len(angles) == 2:
            check.expect(wrap_int(angles[1][2], 16) == model.theta, f"theta {angles[1][2]} != {model.theta}")

        expected = model.pilot_estimates(scenario.pilot_table)
        if aborted:
            got_rows = [r for r in pilh_rows[pilh_at:] if r[0] < abort]
            pilh_at += len(got_rows)
            expected = expected[:len(got_rows)]
            check.expect(len(got_rows) > 0, f"packet {number}: no pilot estimate before reset")
            compare_pilots(check, scenario, got_rows, expected, ls2_ready)
            log(f"packet {number}: {written} final words and {len(got_rows)} pilot estimates before reset")
            continue

        done = [r for r in done_rows if ls2_ready < r[0] <= ls2_ready + DONE_AT]
        check.expect(len(done) == 1 and done[0][0] - ls2_ready == DONE_AT and done[0][1] == ls1.pkt,
                     f"packet {number}: chest_done {done}")
        if done:
            check.expect(done[0][2] == model.smooth_set,
                         f"packet {number}: smoothing set {done[0][2]} != {model.smooth_set}")
        corr = [r for r in corr_rows if ls2_ready < r[0] <= ls2_ready + CORR_AT]
        check.expect(len(corr) == 1 and corr[0][0] - ls2_ready == CORR_AT, f"packet {number}: corr {corr}")
        if corr:
            check.expect(corr[0][1] == ls1.pkt and wrap_int(corr[0][2], 32) == model.delta,
                         f"packet {number}: delta {corr[0][2]} != {model.delta}")

        got_rows = pilh_rows[pilh_at:pilh_at + len(expected)]
        pilh_at += len(expected)
        check.expect(len(got_rows) == len(expected), f"packet {number}: {len(got_rows)} pilot estimates")
        compare_pilots(check, scenario, got_rows, expected, ls2_ready)

        reads = [r for r in ch_rows if r[0] > done[0][0]][:PASS_PAIRS] if done else []
        check.expect(len(reads) == PASS_PAIRS, f"packet {number}: {len(reads)} channel reads")
        for c, row in enumerate(reads):
            check.expect(row[1] == pairs[c], f"channel read {c} of pair {row[1]}")
            for a in range(scenario.num_ant):
                for e in range(2):
                    k = 2 * c - USED_HALF + e
                    got = (row[2 + 4 * a + 2 * e], row[3 + 4 * a + 2 * e])
                    check.expect(got == model.final[a][k], f"channel read bin {k}: {got} != {model.final[a][k]}")
        log(f"packet {number}: raw, final, angles, correction, pilots and reads compared")
    check.expect(len(done_rows) == complete, f"{len(done_rows)} chest_done for {complete} packets")
    check.expect(len(corr_rows) == complete, f"{len(corr_rows)} corrections for {complete} packets")
    check.expect(pilh_at == len(pilh_rows), f"{len(pilh_rows) - pilh_at} extra pilot estimates")
    return models


def compare_pilots(check, scenario, got_rows, expected, ls2_ready):
    for row, (entry, values) in zip(got_rows, expected):
        got = [(row[2 + 2 * a], row[3 + 2 * a]) for a in range(scenario.num_ant)]
        check.expect(row[1] == entry and got == values, f"pilot estimate {row[1]}: {got} != {entry} {values}")
        check.expect(row[0] <= ls2_ready + LAST_FINAL_WRITE + 16, f"pilot estimate {entry} late")


def base_scenario(num_ant, seed):
    rng = np.random.default_rng(seed)
    settings = [{"cp_long": 0, "smooth_en": 1, "taps": chest.reset_taps(), "thr": list(chest.RESET_THRESHOLDS)},
                {"cp_long": 1, "smooth_en": 0, "taps": default_taps(), "thr": [65150, 64000]}]
    scenario = Scenario(num_ant, rng.integers(0, 4, FFT_N), pilot_table_with_collisions(), settings)
    return rng, scenario


def add_packet(scenario, rng, pkt, responses, amplitude, noise, theta_turns, num_data, lead_gap):
    cp_long = scenario.settings[pkt]["cp_long"]
    gap = SYMBOL_CYCLES[cp_long] - PAIRS
    symbols = packet_symbols(rng, scenario, pkt, responses, amplitude, noise, theta_turns, num_data)
    scenario.symbols += symbols
    scenario.gaps += [lead_gap] + [gap] * (len(symbols) - 1)


def single_tap():
    taps = np.zeros((chest.SMOOTH_HALF + 1, chest.SMOOTH_HALF + 1), np.int64)
    taps[:, 0] = chest.TAP_ONE
    return taps


def wrap_int(value, width):
    """Signed value of the low width bits of an integer of any size."""
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def position_of(scenario, pkt):
    """Position of the LS1 symbol of a packet."""
    return next(i for i, s in enumerate(scenario.symbols) if s.kind == KIND_LS1 and s.pkt == pkt)


def directory_of():
    directory = os.environ.get("CK_BUILD_DIR")
    assert directory, "CK_BUILD_DIR is not set"
    return directory


@cocotb.test()
async def delay_20_unbiased(dut):
    """A pure delay of 20 samples comes out of the smoother unbiased and bit-exact."""
    directory = directory_of()
    num_ant = num_antennas(dut)
    rng, scenario = base_scenario(num_ant, 20)
    responses = [channel([20], [np.exp(2j * np.pi * (0.1 + 0.2 * a))]) for a in range(num_ant)]
    add_packet(scenario, rng, 0, responses, 8000.0, 0.0, 0.0, 2, 40)
    await run_stream(dut, directory, scenario)

    check = Checker("delay_20_unbiased")
    sym_rows = check_bin_store(check, directory, scenario)
    models = check_chest(check, directory, scenario, sym_rows)

    truth = 8000.0 / np.sqrt(2) * np.array(responses)
    ls1, ls2 = scenario.symbols[0], scenario.symbols[1]
    taps = scenario.settings[0]["taps"][models[0].smooth_set]
    estimate = float_estimate(scenario.long_qpsk, ls1, ls2, taps)
    plain = float_estimate(scenario.long_qpsk, ls1, ls2, taps, remove_slope=False)
    used = chest.used_bins() % FFT_N
    fixed = models[0].result.h_re + 1j * models[0].result.h_im
    for a in range(num_ant):
        rtl_error = fixed[a][used] / truth[a][used] - 1
        float_error = estimate[a][used] / truth[a][used] - 1
        plain_error = plain[a][used] / truth[a][used] - 1
        log(f"antenna {a}: bias fixed {abs(rtl_error.mean()):.2e}, floating {abs(float_error.mean()):.2e},"
            f" without slope removal {abs(plain_error.mean()):.2e}")
        check.expect(abs(float_error.mean()) < 1e-4, f"floating smoother biased by {abs(float_error.mean())}")
        check.expect(abs(rtl_error.mean()) < 5e-4, f"fixed smoother biased by {abs(rtl_error.mean())}")
        check.expect(np.sqrt(np.mean(abs(rtl_error) ** 2)) < 1e-3, "fixed estimate off the channel")
        check.expect(abs(plain_error.mean()) > 0.02, "smoothing without slope removal shows no bias")
        slope = -20 / FFT_N * 65536
        check.expect(abs(wrap_int(models[0].alpha - round(slope), 16)) <= 2,
                     f"alpha {models[0].alpha} for a 20-sample delay ({slope:.1f})")
    check.finish()


@cocotb.test()
async def multipath_two_packets(dut):
    """Noisy multipath with a residual offset, then a CP 128 packet with smoothing off."""
    directory = directory_of()
    num_ant = num_antennas(dut)
    rng, scenario = base_scenario(num_ant, 31)
    responses = []
    for a in range(num_ant):
        gains = (rng.standard_normal(4) + 1j * rng.standard_normal(4)) * np.exp(-np.arange(4) / 2)
        gains /= np.sqrt(np.sum(abs(gains) ** 2))
        responses.append(channel([12, 15, 19, 26], gains))
    theta = 0.013
    add_packet(scenario, rng, 0, responses, 6000.0, 6000.0 * 0.03, theta, 3, 20)
    flat = [channel([3], [0.9]) for _ in range(num_ant)]
    add_packet(scenario, rng, 1, flat, 5000.0, 50.0, -0.021, 1, 600)
    await run_stream(dut, directory, scenario)

    check = Checker("multipath_two_packets")
    sym_rows = check_bin_store(check, directory, scenario)
    models = check_chest(check, directory, scenario, sym_rows)

    for model, want, cp_long in ((models[0], theta, 0), (models[1], -0.021, 1)):
        measured = wrap_int(model.theta, 16) / 65536
        log(f"rotation per symbol {measured:.5f} turns, applied {want:.5f}")
        check.expect(abs(measured - want) < 2e-3, f"theta {measured} for {want}")
        period = 640 if cp_long else 576
        check.expect(abs(model.delta - want * 2 ** 32 / period) < 2e-3 * 2 ** 32 / period,
                     f"delta {model.delta} for {want}")

    ls1, ls2 = scenario.symbols[0], scenario.symbols[1]
    estimate = float_estimate(scenario.long_qpsk, ls1, ls2, scenario.settings[0]["taps"][models[0].smooth_set])
    used = chest.used_bins() % FFT_N
    fixed = models[0].result.h_re + 1j * models[0].result.h_im
    for a in range(num_ant):
        scale = np.sqrt(np.mean(abs(estimate[a][used]) ** 2))
        difference = np.sqrt(np.mean(abs(fixed[a][used] - estimate[a][used]) ** 2)) / scale
        log(f"antenna {a}: fixed against floating smoother {difference:.2e}")
        check.expect(difference < 2e-3, f"fixed smoother differs from floating by {difference}")

    ls1, ls2 = scenario.symbols[position_of(scenario, 1)], scenario.symbols[position_of(scenario, 1) + 1]
    average = float_estimate(scenario.long_qpsk, ls1, ls2, single_tap())
    final = models[1].result.h_re + 1j * models[1].result.h_im
    worst = np.max(np.abs(final[:, used] - average[:, used]))
    log(f"smoothing off: final estimate within {worst:.2f} of the floating average")
    # Two roundings, by one bit and by two, leave at most 0.75 in each part
    check.expect(worst <= 0.75 * np.sqrt(2) + 1e-9, f"smoothing off moved the average by {worst}")
    check.finish()


@cocotb.test()
async def reset_during_ls2_pass(dut):
    """A reset in the middle of the LS2 pass, then a packet from the first cycle after it."""
    directory = directory_of()
    num_ant = num_antennas(dut)
    rng, scenario = base_scenario(num_ant, 47)
    responses = [channel([5, 9], [0.8, 0.4j]) for _ in range(num_ant)]
    add_packet(scenario, rng, 0, responses, 7000.0, 40.0, 0.004, 0, 30)
    reset_length = 3
    add_packet(scenario, rng, 1, responses, 7000.0, 40.0, -0.006, 2, 100 + reset_length)
    scenario.symbols[2].reset_before = reset_length
    scenario.settings[1]["smooth_en"] = 1
    await run_stream(dut, directory, scenario)

    check = Checker("reset_during_ls2_pass")
    sym_rows = check_bin_store(check, directory, scenario)
    check_chest(check, directory, scenario, sym_rows)
    check.finish()


@cocotb.test()
async def saturation_and_extreme_taps(dut):
    """Full-scale bins and taps at their limits drive every saturation point."""
    directory = directory_of()
    num_ant = num_antennas(dut)
    rng, scenario = base_scenario(num_ant, 53)
    taps = np.zeros((SMOOTH_SETS, chest.SMOOTH_HALF + 1, chest.SMOOTH_HALF + 1), np.int64)
    for h in range(chest.SMOOTH_HALF + 1):
        taps[:, h, 0] = 2047
        taps[:, h, 1:] = [(-2048 if j % 2 else 1200) for j in range(1, chest.SMOOTH_HALF + 1)]
    scenario.settings[0]["taps"] = taps
    responses = [channel([2, 6], [1.0, 0.7j]) for _ in range(num_ant)]
    add_packet(scenario, rng, 0, responses, 15000.0, 30.0, 0.002, 1, 30)
    ls1, ls2 = scenario.symbols[0], scenario.symbols[1]
    for k in (-200, -199, -1, 1, 2, 57, 58, 59, 199, 200):
        n = k % FFT_N
        code = int(scenario.long_qpsk[n])
        for a in range(num_ant):
            # Full-scale inputs, which saturate the raw estimate where the code is 3
            value = -32768 if code == 3 else (32767 if code == 0 else -32768)
            ls1.y_re[a][n] = ls1.y_im[a][n] = value
            ls2.y_re[a][n] = ls2.y_im[a][n] = -value if value != -32768 else 32767
    await run_stream(dut, directory, scenario)

    check = Checker("saturation_and_extreme_taps")
    sym_rows = check_bin_store(check, directory, scenario)
    models = check_chest(check, directory, scenario, sym_rows)
    final = models[0].final[0]
    clipped = sum(1 for k in pass_bins() if abs(final[k][0]) == 32767 or final[k][0] == -32768)
    raw_clipped = sum(1 for k in pass_bins() if 32767 in models[0].raw[0][k])
    log(f"{clipped} final and {raw_clipped} raw values at full scale")
    check.expect(clipped > 0 and raw_clipped > 0, "no value reached a saturation point")
    check.finish()


@cocotb.test()
async def packet_without_ls2(dut):
    """A packet that stops after LS1 leaves no estimate, and the next packet is exact."""
    directory = directory_of()
    num_ant = num_antennas(dut)
    rng, scenario = base_scenario(num_ant, 61)
    responses = [channel([4, 11], [0.9, -0.4]) for _ in range(num_ant)]
    add_packet(scenario, rng, 0, responses, 6000.0, 60.0, 0.003, 0, 20)
    scenario.symbols.pop()
    scenario.gaps.pop()
    scenario.settings[1]["smooth_en"] = 1
    scenario.settings[1]["cp_long"] = 0
    add_packet(scenario, rng, 1, responses, 6000.0, 60.0, -0.004, 1, 40)
    await run_stream(dut, directory, scenario)

    check = Checker("packet_without_ls2")
    sym_rows = check_bin_store(check, directory, scenario)
    models = check_chest(check, directory, scenario, sym_rows)
    check.expect(len(models) == 1, f"{len(models)} complete packets modelled")
    check.finish()


@cocotb.test()
async def long_channel_wide_set(dut):
    """A 48-sample channel takes the widest set and a flat one the narrowest, each from its own thresholds."""
    directory = directory_of()
    num_ant = num_antennas(dut)
    rng, scenario = base_scenario(num_ant, 71)
    responses = []
    for a in range(num_ant):
        delays = np.arange(48)
        gains = (rng.standard_normal(48) + 1j * rng.standard_normal(48)) * np.exp(-delays / 32)
        responses.append(channel(delays + 4, gains / np.sqrt(np.sum(abs(gains) ** 2))))
    add_packet(scenario, rng, 0, responses, 6000.0, 6000.0 * 0.02, 0.001, 1, 20)
    scenario.settings[1].update({"cp_long": 0, "smooth_en": 1, "taps": default_taps()})
    add_packet(scenario, rng, 1, [channel([2], [0.8]) for _ in range(num_ant)], 6000.0, 10.0, 0.0, 1, 40)
    await run_stream(dut, directory, scenario)

    check = Checker("long_channel_wide_set")
    sym_rows = check_bin_store(check, directory, scenario)
    models = check_chest(check, directory, scenario, sym_rows)
    sets = [model.smooth_set for model in models]
    log(f"sets chosen {sets}, spread sums {[model.result.spread_sum for model in models]}")
    check.expect(sets == [SMOOTH_SETS - 1, 0], f"sets {sets} for a long and a flat channel")
    check.finish()


def set_raw_estimate(scenario, raw):
    """Give the first packet the raw estimate raw[k] at bin k and zero elsewhere, in both long symbols."""
    for symbol, sign in ((scenario.symbols[0], 1), (scenario.symbols[1], -1)):
        for k, value in raw.items():
            n = k % FFT_N
            s_i = 1 - 2 * (int(scenario.long_qpsk[n]) & 1)
            s_q = 1 - 2 * ((int(scenario.long_qpsk[n]) >> 1) & 1)
            value = complex(value)
            for a in range(len(symbol.y_re)):
                symbol.y_re[a][n] = sign * int(s_i * value.real - s_q * value.imag)
                symbol.y_im[a][n] = sign * int(s_q * value.real + s_i * value.imag)


@cocotb.test()
async def threshold_tie_keeps_narrower_set(dut):
    """A coherence exactly at a threshold does not count, one step past it does."""
    directory = directory_of()
    num_ant = num_antennas(dut)
    rng, scenario = base_scenario(num_ant, 83)
    add_packet(scenario, rng, 0, [np.zeros(FFT_N, complex)] * num_ant, 0.0, 0.0, 0.0, 1, 20)

    # Two bins side by side make the lag-1 sum 2^16 per antenna, two bins two
    # apart make the lag-2 sum 200 * 256, so the coherence is 200 / 256 and a
    # threshold of 256 * 200 meets it exactly
    set_raw_estimate(scenario, {-100: 256, -99: 256, 50: 200, 52: 256})
    scenario.settings[0]["thr"] = [256 * 200, 256 * 201]
    await run_stream(dut, directory, scenario)

    check = Checker("threshold_tie_keeps_narrower_set")
    sym_rows = check_bin_store(check, directory, scenario)
    models = check_chest(check, directory, scenario, sym_rows)
    spread = tuple(int(v) for v in models[0].result.spread_sum)
    log(f"spread sums {spread}, set {models[0].smooth_set}")
    check.expect(spread == (num_ant << 16, 0, num_ant * 200 * 256, 0), f"spread sums {spread}")
    check.expect(models[0].smooth_set == 1, f"model chose set {models[0].smooth_set} at a tie")
    check.finish()


@cocotb.test()
async def lag2_on_axis_keeps_narrow_set(dut):
    """A lag-1 sum on the diagonal and a lag-2 sum on the axis keep their coherence after normalization."""
    directory = directory_of()
    num_ant = num_antennas(dut)
    rng, scenario = base_scenario(num_ant, 89)
    add_packet(scenario, rng, 0, [np.zeros(FFT_N, complex)] * num_ant, 0.0, 0.0, 0.0, 1, 20)

    # The lag-1 sum is (65000, 65000) and the lag-2 sum (91392, 0) per antenna,
    # a coherence of 0.9942 that lies above the first reset threshold
    set_raw_estimate(scenario, {-100: 250, -99: 260 + 260j, 50: 256, 52: 357})
    await run_stream(dut, directory, scenario)

    check = Checker("lag2_on_axis_keeps_narrow_set")
    sym_rows = check_bin_store(check, directory, scenario)
    models = check_chest(check, directory, scenario, sym_rows)
    spread = tuple(int(v) for v in models[0].result.spread_sum)
    log(f"spread sums {spread}, set {models[0].smooth_set}")
    check.expect(spread == (num_ant * 65000, num_ant * 65000, num_ant * 91392, 0), f"spread sums {spread}")
    check.expect(models[0].smooth_set == 0, f"model chose set {models[0].smooth_set} above the first threshold")
    check.finish()
