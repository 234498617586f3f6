"""Derotator tests against the reference model's derotator stage, its control rules and a floating-point rotation."""

import os

import cocotb
import numpy as np

from ck_model import derotate
from unit_port import play_words

NUM_ANT = int(os.environ.get("CK_NUM_ANT", "1"))
PAIR_W = 48
DATA_AT = 195
PIDX_W = 15
VER_W = 4
RESET_CYCLES = 4
NCO_MOD = 1 << 32
NEXT_DELTA = 4_321


class Stream:
    """Cycle-by-cycle stimulus with its model view."""

    def __init__(self, seed, contexts):
        self.rng = np.random.default_rng(seed)
        self.contexts = contexts
        self.cycles = []
        self.pidx = 0
        self.reset_cycles = set()

    def idle(self, count, valid_rate=0.0, full_scale=False):
        for _ in range(count):
            cycle = derotate.Cycle()
            if self.rng.random() < valid_rate:
                cycle.smp_valid = True
                cycle.pidx = self.pidx
                self.pidx = (self.pidx + 1) % (1 << PIDX_W)
                if full_scale:
                    parts = self.rng.choice([-2048, 2047], size=(NUM_ANT, 2, 2))
                else:
                    parts = self.rng.integers(-2048, 2048, size=(NUM_ANT, 2, 2))
                cycle.data = parts[..., 0] + 1j * parts[..., 1]
            else:
                cycle.data = np.zeros((NUM_ANT, 2), complex)
            self.cycles.append(cycle)

    @property
    def now(self):
        return len(self.cycles)

    @property
    def next_sidx(self):
        return (2 * self.pidx) % (1 << 16)

    def last(self):
        return self.cycles[-1]

    def acquire(self, incr):
        self.last().acq_valid = True
        self.last().acq_incr = incr

    def plan(self, start, pkt):
        self.last().plan_valid = True
        self.last().plan_start = start
        self.last().plan_pkt = pkt

    def run_to(self, sidx, valid_rate):
        while self.next_sidx < sidx:
            self.idle(1, valid_rate=valid_rate)


def pack(cycle, rst_n):
    word = int(rst_n)
    word |= int(cycle.smp_valid) << 1
    word |= (cycle.pidx & 0x7FFF) << 2
    word |= int(cycle.acq_valid) << 17
    word |= (cycle.acq_incr % NCO_MOD) << 18
    word |= int(cycle.plan_valid) << 50
    word |= (cycle.plan_start & 0xFFFF) << 51
    word |= int(cycle.plan_pkt) << 67
    word |= (int(cycle.corr_valid[0]) | (int(cycle.corr_valid[1]) << 1)) << 68
    word |= int(cycle.corr_pkt[0]) << 70
    word |= (cycle.corr_delta[0] % NCO_MOD) << 71
    word |= int(cycle.corr_pkt[1]) << 103
    word |= (cycle.corr_delta[1] % NCO_MOD) << 104
    word |= (cycle.corr_win[0] & 0x7FF) << 158
    word |= (cycle.corr_win[1] & 0x7FF) << 169
    word |= int(cycle.slip_valid) << 180
    word |= int(cycle.slip_pkt) << 181
    word |= int(cycle.slip_late) << 182
    word |= (cycle.slip_win & 0x7FF) << 183
    word |= int(cycle.seq_abort) << 194
    return word


def pack_stream(stream):
    lines = []
    cp0, nd0 = stream.contexts[0]
    cp1, nd1 = stream.contexts[1]
    context = (cp0 | (nd0 << 1) | (cp1 << 11) | (nd1 << 12)) << 136
    for index in range(RESET_CYCLES):
        lines.append(format(context, "x"))
    for index, cycle in enumerate(stream.cycles):
        word = pack(cycle, index not in stream.reset_cycles) | context
        for a in range(NUM_ANT):
            for j in range(2):
                sample = cycle.data[a, j]
                re = int(sample.real) & 0xFFF
                im = int(sample.imag) & 0xFFF
                word |= (re | (im << 12)) << (DATA_AT + a * PAIR_W + j * 24)
        lines.append(format(word, "x"))
    return lines


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def unpack_output(lines):
    pairs = []
    for cycle, line in enumerate(lines):
        if cycle < RESET_CYCLES:
            continue
        assert line[-1].lower() != "x", f"rot_valid unknown in cycle {cycle - RESET_CYCLES}"
        if not int(line[-1], 16) & 1:
            continue
        assert "x" not in line.lower(), f"unknown output bits in cycle {cycle - RESET_CYCLES}: {line}"
        word = int(line, 16)
        pidx = (word >> 4) & 0x7FFF
        data = np.zeros((NUM_ANT, 2), complex)
        base = 4 + PIDX_W
        for a in range(NUM_ANT):
            for j in range(2):
                field = word >> (base + a * PAIR_W + j * 24)
                data[a, j] = complex(signed(field, 12), signed(field >> 12, 12))
        ver_field = word >> (base + NUM_ANT * PAIR_W)
        ver = (ver_field & 0xF, (ver_field >> VER_W) & 0xF)
        origin = (ver_field >> (2 * VER_W)) & 0x7FFF
        pairs.append((cycle - RESET_CYCLES, pidx, data, ver, origin))
    return pairs


async def run_stream(dut, name, stream):
    lines = await play_words(dut, os.environ["CK_BUILD_DIR"], "derotate", name, pack_stream(stream))
    return unpack_output(lines)


def check_against_model(dut, name, stream, rtl_pairs):
    result = derotate.control(stream.cycles, stream.contexts)
    expected = derotate.control_output(result)
    assert len(rtl_pairs) == len(result.pairs), (
        f"{name}: {len(rtl_pairs)} pairs out, {len(result.pairs)} expected")
    origins = 0
    for index, (got, pair, data) in enumerate(zip(rtl_pairs, result.pairs, expected)):
        cycle, pidx, rtl_data, ver, origin = got
        assert cycle == pair.cycle + derotate.LATENCY, (
            f"{name}: pair {pidx} left in cycle {cycle}, expected {pair.cycle + derotate.LATENCY}")
        assert pidx == pair.pidx, f"{name}: pair {index} has index {pidx}, expected {pair.pidx}"
        assert ver == pair.ver, f"{name}: pair {pidx} version {ver}, expected {pair.ver}"
        assert np.array_equal(rtl_data, data), (
            f"{name}: pair {pidx} data {rtl_data.tolist()}, expected {data.tolist()}")

        # Check the reported origin where an acquisition's first pair leaves
        if pair.first:
            want = result.segments[pair.segment].origin
            assert origin == want, f"{name}: acquisition origin {origin} at pair {pidx}, expected {want}"
            origins += 1
    dut._log.info("%s: %d pairs bit-exact, %d boundaries applied, %d origins reported", name,
                  len(rtl_pairs), len(result.applied), origins)
    return result


def check_float(dut, name, result, rtl_pairs, grid=()):
    """Compare with an ideal rotation and check the phase recursion independently."""
    worst = 0.0
    previous = None
    previous_inc = None
    for pair, got in zip(result.pairs, rtl_pairs):
        if pair.first:
            previous = 0
            previous_inc = None
        for j in range(2):
            phase = pair.phase[j]
            sidx = (2 * pair.pidx + j) % (1 << 16)
            if previous is not None:
                assert (previous + pair.inc[j]) % NCO_MOD == phase, (
                    f"{name}: phase of sample {sidx} is not continuous")
            if previous_inc is not None and pair.inc[j] != previous_inc:
                assert sidx in grid, f"{name}: increment changed at sample {sidx}, off the grid"
            previous = phase
            previous_inc = pair.inc[j]
            angle = 2 * np.pi * phase / NCO_MOD
            ideal = pair.data[:, j] * np.exp(1j * angle)
            ideal = np.clip(ideal.real, -2048, 2047) + 1j * np.clip(ideal.imag, -2048, 2047)
            error = np.abs(got[2][:, j] - ideal).max()
            worst = max(worst, error)
    dut._log.info("%s: worst error against the ideal rotation %.2f LSB", name, worst)
    assert worst < 1.5, f"{name}: rotation error {worst:.2f} LSB"


async def run_and_check(dut, name, stream, grid=()):
    """Run a stream and compare it with the model's pairs and with an ideal rotation."""
    rtl_pairs = await run_stream(dut, name, stream)
    result = check_against_model(dut, name, stream, rtl_pairs)
    check_float(dut, name, result, rtl_pairs, grid)
    return rtl_pairs, result


def boundaries_of(start, period, num_data, slips=()):
    """Window starts of a grid, moved by its slips (window, late)."""
    grid = []
    for k in range(num_data + 3):
        moved = sum((1 if late else -1) for window, late in slips if window <= k)
        grid.append((start + k * period + moved) % (1 << 16))
    return grid


def window_ahead(stream, grid, margin=64):
    """First window of a grid that starts at least margin samples ahead of the input."""
    for k, sidx in enumerate(grid):
        if ((sidx - stream.next_sidx) % (1 << 16)) < (1 << 15) and (sidx - stream.next_sidx) % (1 << 16) >= margin:
            return k
    raise AssertionError("no window ahead of the input")


def correct(cycle, port, pkt, delta, window):
    """Present a correction on one port, measured on window - 6 so that it lands at window."""
    valid = list(cycle.corr_valid)
    pkts = list(cycle.corr_pkt)
    deltas = list(cycle.corr_delta)
    wins = list(cycle.corr_win)
    valid[port] = True
    pkts[port] = pkt
    deltas[port] = delta
    wins[port] = window - derotate.LAND_DISTANCE
    cycle.corr_valid, cycle.corr_pkt, cycle.corr_delta, cycle.corr_win = (
        tuple(valid), tuple(pkts), tuple(deltas), tuple(wins))


def lead_in(stream):
    """Enough valid pairs for the acquisition's pair to lie in the stream."""
    stream.idle(derotate.ACQ_LATENCY + 4, valid_rate=1.0)


@cocotb.test()
async def corrections_at_odd_and_even_boundaries(dut):
    """Corrections land at the sixth window after their own, on odd and even starts, with the phase continuous."""
    stream = Stream(11, contexts=[(0, 12), (1, 10)])
    lead_in(stream)
    stream.idle(1, valid_rate=0.9)
    stream.acquire(-29_000_000)
    stream.idle(60, valid_rate=0.9)
    odd_start = (stream.next_sidx - 101) | 1
    stream.idle(400, valid_rate=0.95)
    odd_grid = boundaries_of(odd_start, 576, 12)

    # Plan an odd grid in the past and correct it from both ports
    stream.idle(1, valid_rate=0.95)
    stream.plan(odd_start, 0)
    stream.idle(50, valid_rate=0.95)
    first_land = max(7, window_ahead(stream, odd_grid))
    correct(stream.last(), 0, 0, 123_457, first_land)
    stream.run_to(odd_grid[first_land] + 200, 0.95)
    second_land = window_ahead(stream, odd_grid)
    correct(stream.last(), 0, 0, -40_001, second_land)
    correct(stream.last(), 1, 0, 7_777, second_land)
    stream.run_to(odd_grid[-1] + 200, 0.95)

    # Start a second packet on an even grid
    stream.idle(1, valid_rate=0.95)
    stream.acquire(31_000_001)
    stream.idle(300, valid_rate=1.0)
    even_start = (stream.next_sidx - 200) & ~1
    even_grid = boundaries_of(even_start, 640, 10)
    stream.idle(1, valid_rate=1.0)
    stream.plan(even_start, 1)
    stream.idle(30, valid_rate=1.0)
    third_land = max(6, window_ahead(stream, even_grid))
    correct(stream.last(), 1, 1, -555_555, third_land)
    stream.run_to(even_grid[third_land] + 100, 0.8)
    fourth_land = window_ahead(stream, even_grid)
    correct(stream.last(), 0, 1, 99_999, fourth_land)
    stream.run_to(even_grid[-1] + 100, 0.8)
    stream.idle(40)

    rtl_pairs, result = await run_and_check(dut, "odd and even", stream, set(odd_grid) | set(even_grid))
    applied = [sidx for sidx, _, _ in result.applied]
    dut._log.info("odd and even: applied at %s", applied)
    want = [odd_grid[first_land], odd_grid[second_land], even_grid[third_land], even_grid[fourth_land]]
    assert applied == want, f"odd and even: applied at {applied}, expected {want}"
    assert any(s % 2 == 1 for s in applied[:2]), "no correction applied at an odd boundary"
    assert any(s % 2 == 0 for s in applied[2:]), "no correction applied at an even boundary"


@cocotb.test()
async def stale_corrections_are_discarded(dut):
    """Corrections for another packet, before the plan, at acquisition, past the last window or after the packet do nothing."""
    stream = Stream(12, contexts=[(0, 1), (0, 9)])
    lead_in(stream)
    stream.idle(1, valid_rate=1.0)
    stream.acquire(5_000_000)
    stream.idle(20, valid_rate=1.0)

    # Correct before any plan
    correct(stream.last(), 0, 0, 1_000_000, 8)
    correct(stream.last(), 1, 1, 1_000_000, 8)
    stream.idle(100, valid_rate=1.0)
    start = stream.next_sidx - 150
    stream.idle(1, valid_rate=1.0)
    stream.plan(start, 0)
    stream.idle(20, valid_rate=1.0)

    # Correct with the wrong packet bit, and for a window past the packet's last
    correct(stream.last(), 1, 1, 2_000_000, 6)
    stream.idle(1, valid_rate=1.0)
    correct(stream.last(), 0, 0, 2_500_000, 8)
    stream.idle(1400, valid_rate=1.0)

    # Correct after the last window of the packet has passed
    correct(stream.last(), 0, 0, 3_000_000, 6)
    stream.idle(200, valid_rate=1.0)

    # Correct in the cycle of a new acquisition
    stream.idle(1, valid_rate=1.0)
    stream.acquire(-1_234_567)
    correct(stream.last(), 0, 0, 4_000_000, 6)
    correct(stream.last(), 1, 0, 4_000_000, 6)
    stream.idle(300, valid_rate=1.0)

    # Correct one cycle before a new acquisition, with the grid running
    stream.idle(1, valid_rate=1.0)
    stream.plan(stream.next_sidx - 40, 1)
    stream.idle(30, valid_rate=1.0)
    correct(stream.last(), 0, 1, 5_000_000, 8)
    correct(stream.last(), 1, 1, 70_000, 8)
    stream.idle(1, valid_rate=1.0)
    stream.acquire(2_222_222)
    stream.idle(300, valid_rate=1.0)
    last_start = stream.next_sidx - 40
    stream.plan(last_start, 1)
    last_grid = boundaries_of(last_start, 576, 9)

    # Correct once validly so that any leftover of the discarded ones would show
    stream.idle(30, valid_rate=1.0)
    correct(stream.last(), 1, 1, 12_345, 6)
    stream.run_to(last_grid[-1] + 100, 1.0)
    stream.idle(40)

    rtl_pairs, result = await run_and_check(dut, "stale", stream, set(last_grid))
    assert len(result.applied) == 1, f"stale: applied at {result.applied}, expected only the last one"
    assert result.applied[0][0] == last_grid[6], "stale: the valid correction landed off its window"
    assert result.applied[0][1] == (2_222_222 - 12_345) % NCO_MOD, "stale: wrong increment applied"
    assert all(max(ver) <= 1 for _, _, _, ver, _ in rtl_pairs), "version moved without a valid correction"


@cocotb.test()
async def drain_with_input_stopped(dut):
    """Every pair leaves a fixed latency after it entered, with no input behind it."""
    stream = Stream(13, contexts=[(0, 2), (0, 2)])
    lead_in(stream)
    stream.idle(1, valid_rate=1.0)
    stream.acquire(123_456_789)
    stream.idle(77, valid_rate=0.7, full_scale=True)
    last_cycle = stream.now - 1
    while not stream.cycles[last_cycle].smp_valid:
        last_cycle -= 1
    stream.idle(60)

    rtl_pairs, result = await run_and_check(dut, "drain", stream)
    sent = sum(c.smp_valid for c in stream.cycles)
    assert len(rtl_pairs) == sent, f"drain: {len(rtl_pairs)} of {sent} pairs left"
    assert rtl_pairs[-1][0] == last_cycle + derotate.LATENCY, "drain: last pair late"


def cycle_of_sample(stream, sidx):
    for index, cycle in enumerate(stream.cycles):
        if cycle.smp_valid and cycle.pidx == (sidx % (1 << 16)) >> 1:
            return index
    raise AssertionError(f"sample {sidx} never presented")


@cocotb.test()
async def corrections_at_the_settling_limit(dut):
    """A correction presented five cycles before its window start lands there."""
    stream = Stream(14, contexts=[(0, 14), (0, 14)])
    lead_in(stream)
    stream.idle(1, valid_rate=1.0)
    stream.acquire(2_000_000)
    stream.idle(300, valid_rate=1.0)
    start = stream.next_sidx - 101
    stream.idle(1, valid_rate=1.0)
    stream.plan(start, 0)
    grid = boundaries_of(start, 576, 14)
    stream.run_to(grid[-1] + 100, 0.9)
    stream.idle(40)

    # Place corrections exactly the settling cycles before their windows
    for k in (6, 9, 11, 15):
        at = cycle_of_sample(stream, grid[k]) - derotate.SETTLE
        correct(stream.cycles[at], 0, 0, 10_000 * k, k)

    rtl_pairs, result = await run_and_check(dut, "settling limit", stream, set(grid))
    applied = [sidx for sidx, _, _ in result.applied]
    dut._log.info("settling limit: applied at %s", applied)
    assert applied == [grid[6], grid[9], grid[11], grid[15]], f"settling limit: applied at {applied}"


@cocotb.test()
async def slips_move_the_grid(dut):
    """Slips in both directions move the window starts, and corrections land on the moved starts."""
    stream = Stream(16, contexts=[(1, 14), (0, 3)])
    lead_in(stream)
    stream.idle(1, valid_rate=1.0)
    stream.acquire(-7_000_000)
    stream.idle(200, valid_rate=0.9)
    start = stream.next_sidx - 300
    stream.idle(1, valid_rate=0.9)
    stream.plan(start, 0)
    stream.idle(20, valid_rate=0.9)
    slips = []

    def slip(window, late):
        stream.last().slip_valid = True
        stream.last().slip_pkt = 0
        stream.last().slip_late = late
        stream.last().slip_win = window
        slips.append((window, late))

    # Slip a window far ahead, then the very next one, then correct past both
    slip(6, False)
    grid = boundaries_of(start, 640, 14, slips)
    stream.idle(5, valid_rate=0.9)
    correct(stream.last(), 0, 0, 80_000, 7)
    stream.run_to(grid[7] + 50, 0.9)
    slip(8, True)
    grid = boundaries_of(start, 640, 14, slips)
    stream.run_to(grid[8] - 80, 0.9)
    slip(9, True)
    grid = boundaries_of(start, 640, 14, slips)
    stream.idle(2, valid_rate=0.9)
    correct(stream.last(), 1, 0, -60_000, 10)
    stream.run_to(grid[10] + 50, 0.9)
    slip(11, False)
    stream.idle(3, valid_rate=0.9)
    slip_late_window = window_ahead(stream, boundaries_of(start, 640, 14, slips)) + 1
    grid = boundaries_of(start, 640, 14, slips)
    correct(stream.last(), 0, 0, 33_333, max(12, slip_late_window))
    landing = max(12, slip_late_window)
    stream.run_to(grid[-1] + 100, 0.9)

    # Slips of another packet or before any plan do nothing
    stream.idle(1, valid_rate=0.9)
    stream.last().slip_valid = True
    stream.last().slip_pkt = 1
    stream.last().slip_win = 5
    stream.idle(40)

    rtl_pairs, result = await run_and_check(dut, "slips", stream, set(grid))
    applied = [sidx for sidx, _, _ in result.applied]
    want = [grid[7], grid[10], grid[landing]]
    dut._log.info("slips: grid %s, applied at %s", grid, applied)
    assert applied == want, f"slips: applied at {applied}, expected {want}"
    assert len(result.slips) == 4, f"slips: {len(result.slips)} taken, expected 4"


@cocotb.test()
async def slip_and_correction_on_one_window(dut):
    """A slip and a correction for the same window put the step at the moved window start, on odd and even samples."""
    stream = Stream(18, contexts=[(0, 14), (0, 14)])
    lead_in(stream)
    stream.idle(1, valid_rate=1.0)
    stream.acquire(9_000_000)
    stream.idle(200, valid_rate=0.9)
    start = (stream.next_sidx - 200) | 1
    stream.idle(1, valid_rate=0.9)
    stream.plan(start, 0)
    slips = [(7, True), (10, False)]
    grid = boundaries_of(start, 576, 14, slips)
    stream.run_to(grid[-1] + 100, 0.9)
    stream.idle(40)

    # Present each slip 60 cycles and its correction 57 cycles before the window
    for (window, late), delta in zip(slips, (45_000, -65_000)):
        at = cycle_of_sample(stream, boundaries_of(start, 576, 14)[window]) - 60
        stream.cycles[at].slip_valid = True
        stream.cycles[at].slip_pkt = 0
        stream.cycles[at].slip_late = late
        stream.cycles[at].slip_win = window
        correct(stream.cycles[at + 3], 0, 0, delta, window)

    rtl_pairs, result = await run_and_check(dut, "slip and correction", stream, set(grid))
    applied = [sidx for sidx, _, _ in result.applied]
    dut._log.info("slip and correction: applied at %s", applied)
    assert applied == [grid[7], grid[10]], f"slip and correction: applied at {applied}"
    assert grid[7] % 2 == 0 and grid[10] % 2 == 1


@cocotb.test()
async def version_wraps_after_sixteen_landings(dut):
    """Seventeen landings in one packet take the version through zero and on to one."""
    num_data = 24
    stream = Stream(19, contexts=[(0, num_data), (0, num_data)])
    lead_in(stream)
    stream.idle(1, valid_rate=1.0)
    stream.acquire(1_000_000)
    stream.idle(200, valid_rate=0.95)
    start = stream.next_sidx - 100
    stream.idle(1, valid_rate=0.95)
    stream.plan(start, 0)
    grid = boundaries_of(start, 576, num_data)
    stream.run_to(grid[-1] + 100, 0.95)
    stream.idle(40)

    # Land one correction at each window from 6 on
    landings = list(range(6, 23))
    for k in landings:
        correct(stream.cycles[cycle_of_sample(stream, grid[k]) - 20], k % 2, 0, 1_000 * k, k)

    rtl_pairs, result = await run_and_check(dut, "version wrap", stream, set(grid))
    versions = [version for _, _, version in result.applied]
    dut._log.info("version wrap: versions %s", versions)
    assert [sidx for sidx, _, _ in result.applied] == [grid[k] for k in landings]
    assert versions == [(n + 1) % 16 for n in range(len(landings))]
    assert rtl_pairs[-1][3] == (1, 1), f"version wrap: last pair version {rtl_pairs[-1][3]}"


def gap_stream(seed, gap_rate, count=5200):
    """One packet's pairs and events, spread over cycles by a gap pattern.

    Every event sits at a fixed cycle distance from a chosen pair, as the
    units around the derotator place them, so only the cycles between pairs
    change with the gaps.
    """
    rng = np.random.default_rng(seed)
    parts = rng.integers(-2048, 2048, size=(count, NUM_ANT, 2, 2))
    data = parts[..., 0] + 1j * parts[..., 1]
    gaps = np.random.default_rng(seed + int(100 * gap_rate)).random(4 * count) < gap_rate
    events = {
        300: dict(acq_valid=True, acq_incr=-12_345_678),
        1900: dict(plan_valid=True, plan_start=2 * 1300 + 1, plan_pkt=0),
        2100: dict(corr=(0, 0, 222_222, 1)),
        3300: dict(slip=(0, True, 9)),
        3500: dict(corr=(1, 0, -33_333, 6)),
    }
    stream = Stream(seed, contexts=[(0, 14), (0, 14)])
    index = 0
    marks = {}
    cycle = 0
    while index < count:
        item = derotate.Cycle(data=np.zeros((NUM_ANT, 2), complex))
        if not gaps[cycle] or cycle < derotate.ACQ_LATENCY:
            item.smp_valid = True
            item.pidx = index
            item.data = data[index]
            marks[index] = len(stream.cycles)
            index += 1
        stream.cycles.append(item)
        cycle += 1
    stream.idle(40)

    # Present each event 44 cycles after its pair, the detector's latency
    for pair, fields in events.items():
        at = marks[pair] + derotate.ACQ_LATENCY
        target = stream.cycles[at]
        for name, value in fields.items():
            if name == "corr":
                correct(target, value[0], value[1], value[2], value[3] + derotate.LAND_DISTANCE)
            elif name == "slip":
                target.slip_valid = True
                target.slip_pkt, target.slip_late, target.slip_win = value
            else:
                setattr(target, name, value)
    return stream


@cocotb.test()
async def input_gaps_change_no_value(dut):
    """The same pairs and events with and without input gaps give the same derotated pairs and versions."""
    outputs = []
    for name, rate in (("no gaps", 0.0), ("gaps", 0.3)):
        stream = gap_stream(17, rate)
        rtl_pairs = await run_stream(dut, name, stream)
        result = check_against_model(dut, name, stream, rtl_pairs)
        assert len(result.applied) == 2, f"{name}: applied at {result.applied}, expected two"
        assert len(result.slips) == 1, f"{name}: slip not taken"
        outputs.append({pidx: (data, ver) for _, pidx, data, ver, _ in rtl_pairs})
    differ = [pidx for pidx in outputs[0] if pidx >= 300
              and (not np.array_equal(outputs[0][pidx][0], outputs[1][pidx][0])
                   or outputs[0][pidx][1] != outputs[1][pidx][1])]
    assert not differ, f"gaps changed {len(differ)} pairs, the first {differ[:5]}"
    dut._log.info("gaps: %d pairs equal with and without gaps", len(outputs[0]))


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset with pairs in flight drops them and clears the state; the cycle after it is taken."""
    stream = Stream(15, contexts=[(0, 8), (0, 8)])
    lead_in(stream)
    stream.idle(1, valid_rate=1.0)
    stream.acquire(7_654_321)
    stream.idle(200, valid_rate=1.0)
    stream.plan(stream.next_sidx - 300, 0)
    stream.idle(40, valid_rate=1.0)
    correct(stream.last(), 0, 0, 55_555, 6)
    stream.idle(300, valid_rate=1.0)
    split = stream.now
    stream.idle(3, valid_rate=1.0)
    stream.reset_cycles.update(range(split, split + 3))
    stream.idle(5, valid_rate=1.0)
    stream.acquire(-3_333_333)
    stream.idle(200, valid_rate=1.0)
    stream.idle(40)

    rtl_pairs = await run_stream(dut, "reset", stream)

    # Expect the first part up to the reset, then the second part from a fresh start
    before = derotate.control(stream.cycles[:split], stream.contexts)
    after = derotate.control(stream.cycles[split + 3:], stream.contexts)
    kept = [p for p in before.pairs if p.cycle + derotate.LATENCY < split]
    for pair in after.pairs:
        pair.cycle += split + 3
    expected_pairs = kept + after.pairs
    before.pairs = kept
    expected = derotate.control_output(before) + derotate.control_output(after)
    assert len(rtl_pairs) == len(expected_pairs), (
        f"reset: {len(rtl_pairs)} pairs out, {len(expected_pairs)} expected")
    for got, pair, data in zip(rtl_pairs, expected_pairs, expected):
        assert got[0] == pair.cycle + derotate.LATENCY, f"reset: pair {pair.pidx} left in cycle {got[0]}"
        assert got[1] == pair.pidx and got[3] == pair.ver, f"reset: pair {pair.pidx} tag differs"
        assert np.array_equal(got[2], data), f"reset: pair {pair.pidx} data differs"
    first_after = after.pairs[0]
    assert first_after.cycle == split + 3, "reset: the first cycle after reset was not taken"
    dut._log.info("reset: %d pairs before and %d after the reset match", len(kept), len(after.pairs))


def present_slip(cycle, pkt, late, window):
    cycle.slip_valid = True
    cycle.slip_pkt = pkt
    cycle.slip_late = late
    cycle.slip_win = window


def start_packet(stream, incr, pkt, behind):
    """Acquire, then plan a grid whose first window started behind samples before the input."""
    stream.idle(1, valid_rate=0.9)
    stream.acquire(incr)
    stream.idle(300, valid_rate=0.9)
    start = stream.next_sidx - behind
    stream.idle(1, valid_rate=0.9)
    stream.plan(start, pkt)
    cp_long, num_data = stream.contexts[pkt]
    return boundaries_of(start, 640 if cp_long else 576, num_data), start


def next_packet(stream, incr, pkt):
    """Acquire and plan a new packet with a late slip and a correction on one window."""
    grid, start = start_packet(stream, incr, pkt, 151)
    stream.idle(30, valid_rate=0.9)
    landing = max(6, window_ahead(stream, grid))
    present_slip(stream.last(), pkt, True, landing)
    stream.idle(3, valid_rate=0.9)
    correct(stream.last(), 1, pkt, NEXT_DELTA, landing)
    cp_long, num_data = stream.contexts[pkt]
    grid = boundaries_of(start, 640 if cp_long else 576, num_data, [(landing, True)])
    stream.run_to(grid[-1] + 100, 0.9)
    stream.idle(40)
    return grid, landing


def check_after_abort(dut, name, result, rtl_pairs, incr, grid, landing):
    """Only the new packet's correction lands, and the aborted packet's pairs never change version."""
    want = [(grid[landing], (incr - NEXT_DELTA) % NCO_MOD, 1)]
    assert result.applied == want, f"{name}: applied {result.applied}, expected {want}"
    aborted = len(result.segments) - 2
    held = [got for got, pair in zip(rtl_pairs, result.pairs) if pair.segment == aborted]
    assert held, f"{name}: no pair of the aborted packet left"
    moved = [got[1] for got in held if got[3] != (0, 0)]
    assert not moved, f"{name}: version moved after the abort at pairs {moved[:5]}"
    dut._log.info("%s: %d pairs of the aborted packet kept version 0, new packet landed at %d", name,
                  len(held), grid[landing])


@cocotb.test()
async def abort_drops_a_pending_correction(dut):
    """An abort drops a correction accepted before it, still in the sum or settled, and keeps the increment."""
    for name, distance in (("abort behind the sum", 1), ("abort on a settled correction", 30)):
        stream = Stream(20 + distance, contexts=[(0, 12), (1, 10)])
        lead_in(stream)
        grid, _ = start_packet(stream, -21_000_000, 0, 150)
        stream.idle(30, valid_rate=0.9)
        landing = max(6, window_ahead(stream, grid))
        correct(stream.last(), 0, 0, 250_000, landing)
        stream.idle(distance, valid_rate=0.9)
        stream.last().seq_abort = True
        stream.run_to(grid[landing] + 1200, 0.9)
        new_grid, new_landing = next_packet(stream, 13_000_000, 1)

        rtl_pairs, result = await run_and_check(dut, name, stream, set(new_grid))
        check_after_abort(dut, name, result, rtl_pairs, 13_000_000, new_grid, new_landing)


@cocotb.test()
async def abort_drops_a_pending_slip(dut):
    """An abort drops a slip that waits for a later window, taken before the abort or in its cycle."""
    for name, distance in (("slip with the abort", 0), ("slip before the abort", 20)):
        stream = Stream(30 + distance, contexts=[(0, 14), (1, 10)])
        lead_in(stream)
        grid, _ = start_packet(stream, 8_000_000, 0, 200)
        stream.idle(30, valid_rate=0.9)
        window = max(6, window_ahead(stream, grid) + 2)
        correct(stream.last(), 0, 0, 70_000, window)
        stream.idle(25 - distance, valid_rate=0.9)
        present_slip(stream.last(), 0, False, window)
        stream.idle(distance, valid_rate=0.9)
        stream.last().seq_abort = True
        stream.run_to(grid[window] + 1200, 0.9)
        new_grid, new_landing = next_packet(stream, -6_000_000, 1)

        rtl_pairs, result = await run_and_check(dut, name, stream, set(new_grid))
        assert result.slips[-1][1:] == (new_landing, True), f"{name}: slips taken {result.slips}"
        check_after_abort(dut, name, result, rtl_pairs, -6_000_000, new_grid, new_landing)


@cocotb.test()
async def corrections_and_slips_after_an_abort_are_ignored(dut):
    """Corrections and slips of the aborted packet from the abort's cycle on find the grid idle."""
    stream = Stream(27, contexts=[(1, 12), (0, 9)])
    lead_in(stream)
    grid, _ = start_packet(stream, -3_000_000, 0, 180)
    stream.idle(30, valid_rate=0.9)
    window = max(6, window_ahead(stream, grid) + 1)

    # Correct in the abort's cycle, slip in the next one and correct again later
    stream.last().seq_abort = True
    correct(stream.last(), 1, 0, 90_000, window)
    stream.idle(1, valid_rate=0.9)
    present_slip(stream.last(), 0, True, window)
    stream.idle(20, valid_rate=0.9)
    correct(stream.last(), 0, 0, -15_000, window)
    stream.run_to(grid[window] + 1200, 0.9)
    new_grid, new_landing = next_packet(stream, 2_500_000, 0)

    rtl_pairs, result = await run_and_check(dut, "after abort", stream, set(new_grid))
    assert len(result.slips) == 1, f"after abort: slips taken {result.slips}, expected only the new one"
    check_after_abort(dut, "after abort", result, rtl_pairs, 2_500_000, new_grid, new_landing)
