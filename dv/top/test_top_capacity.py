"""Alignment buffer capacity at the worst accepted timing settings."""

import os

import cocotb

import top_capacity as tc
import top_packets as tp
from top_checks import (BUILD_MASK, check_results, check_strobes, configure, fail_on_beats, model_tables,
                        packets_entered)
from top_env import HARNESS_CYCLES, NUM_ANT, Runner, check_assertions, start

# Worst case of the alignment buffer's capacity check: CP 128, Nc 2, back-off 127, tolerance 0, and the longest
# search that the commit check then accepts, which puts the first LS1 read 923 pairs behind the write side when
# theta1 is even and 922 when it is odd
WORST = tc.WorstCase(cp_long=1, nc=2, backoff=127, tol=0, search_len=513)
FIRST_READ_DISTANCE = {0: 923, 1: 922}
FULL_RUN_SLIPS = 76

SLIPS = int(os.environ.get("CK_CAPACITY_SLIPS", str(FULL_RUN_SLIPS)))
CAPACITY_SYMBOLS = tc.symbols_for(SLIPS)
SEED = "top/capacity"


def log(dut, message):
    dut._log.info(f"capacity: {message}")


def check_plan(dut, expected, config):
    """Check that the model's packet is the worst case with its run of early slips and no cut."""
    ok = [p for p in expected.packets if p.decision.ok]
    assert len(ok) == 1 and len(expected.packets) == 1, f"capacity: the model received {len(ok)} packets, needs 1"
    packet = ok[0]
    decision = packet.decision
    theta_s = packet.fall + config.timing.search_offset
    assert (decision.theta1, decision.p1) == (theta_s, theta_s + WORST.search_len - 1), (
        f"capacity: theta1 {decision.theta1} and p1 {decision.p1} are not the ends of the search from {theta_s}")
    assert len(packet.windows) == config.num_data + 2 and packet.cut is None, (
        f"capacity: the model issued {len(packet.windows)} windows and cut the packet at {packet.cut}")
    late = [target for _, is_late, target in packet.slips if is_late]
    early = [target for _, is_late, target in packet.slips if not is_late]
    assert not late and len(early) == SLIPS, (
        f"capacity: the model accepts early slips at {early} and late ones at {late}, the test needs {SLIPS} early ones")

    # Expect the derived distances: the first LS1 read, then one sample more for each early slip, as no slip of
    # the reset pilot table holds an issue
    distances = tc.read_distances(packet)
    start = packet.windows[0].start
    first = FIRST_READ_DISTANCE[decision.theta1 & 1]
    derived = first + (start >> 1) - ((start - SLIPS) >> 1)
    assert distances[0] == first, (
        f"capacity: LS1 is first read {distances[0]} pairs behind the write side, derived {first}")
    assert max(distances) == derived <= tc.READ_LIMIT, (
        f"capacity: windows are read up to {max(distances)} pairs behind the write side, derived {derived}")
    log(dut, f"model: {SLIPS} early slips at windows {early[0]} to {early[-1]}, read distance "
             f"{distances[0]} pairs at LS1 and {max(distances)} at most, {len(expected.beats)} beats")


@cocotb.test()
async def capacity_worst_case_early_slips(dut):
    """CP 128, Nc 2, back-off 127, tolerance 0, search length 513, theta1 and p1 at the two ends of the search, and
    a run of early slips: no cut, and every beat, strobe and result register as the model."""
    assert NUM_ANT == 1, f"the capacity test runs on the one-antenna build, this one has {NUM_ANT}"
    tables = model_tables()
    samples, config = tc.worst_capture(lambda text: log(dut, text), tables, WORST, CAPACITY_SYMBOLS, SEED)
    expected = tp.expected_single(samples, tables, config)
    check_plan(dut, expected, config)

    apb = await start(dut)
    await configure(dut, apb, tables, config)
    runner = Runner(dut, "capacity")
    valid, pairs = tp.stimulus(samples, BUILD_MASK)
    log(dut, f"{len(valid)} cycles of stimulus in {-(-len(valid) // HARNESS_CYCLES)} runs")
    beats, events = await tc.stream_in_runs(dut, runner, valid, pairs, len(expected.beats), "capacity")
    fail_on_beats(beats, expected.beats, "capacity")
    assert len(beats) == len(expected.beats), f"capacity: {len(beats)} beats, model {len(expected.beats)}"
    check_strobes(events, expected.detections,
                  expected.false_triggers + expected.sync_failures + packets_entered(expected, samples.shape[1]),
                  "capacity")
    await check_results(apb, expected, "capacity")
    log(dut, f"{len(beats)} beats, strobes and result registers match the model, with {SLIPS} early slips")
    await check_assertions(dut)
