"""Alignment buffer overrun of a long packet, then a packet received normally."""

import dataclasses

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import top_capacity as tc
import top_packets as tp
from ck_model import air, fft
from top_checks import (BUILD_MASK, DRAIN_MARGIN, check_results, check_strobes, commit, configure, fail_on_beats,
                        packets_entered, quiet, wait_beats)
from top_env import HARNESS_CYCLES, NUM_ANT, REGS, Runner, check_assertions, start

# Worst case at CP 64: Nc 2, back-off 63, tolerance 0 and the longest search the commit check then accepts
WORST = tc.WorstCase(cp_long=0, nc=2, backoff=63, tol=0, search_len=513)

# Move the pilots of the bin store's lanes after lane 210 to the lanes just below it. The tracker's slip request
# then arrives in the cycle before a window issue at CP 64 and holds it, so every early slip costs one and a
# half pairs and the packet is cut after about 110 slips. With the reset pilot table no slip holds an issue and
# no packet can be cut.
LAST_PILOT_LANE = 210

# Data symbols of the long packet, enough for the cut and a few symbols after it
LONG_SYMBOLS = 680
NEXT_SYMBOLS = 3
SEED = "top/overrun"
STEP_CYCLES = 2048


def log(dut, message):
    dut._log.info(f"overrun: {message}")


def lane_of_bins():
    """Bin store lane of every FFT bin: lane j carries bins bitrev(j) and bitrev(j) + 256."""
    lanes = {}
    for j, k in enumerate(fft.bitrev(np.arange(fft.LANE_N), 8)):
        lanes[int(k)] = j
        lanes[int(k) + fft.LANE_N] = j
    return lanes


def holding_tables():
    """The model's tables with every pilot in a lane up to LAST_PILOT_LANE, the moved ones just below it."""
    tables = air.make_tables()
    lanes = lane_of_bins()
    order = fft.bitrev(np.arange(fft.LANE_N), 8)
    used = {int(b) for b in air.USED_BINS}
    bins = [int(b) for b in tables.pilot_bins if lanes[int(b) % 512] <= LAST_PILOT_LANE]
    lane = LAST_PILOT_LANE
    while len(bins) < len(tables.pilot_bins):
        for candidate in (int(order[lane]), int(order[lane]) - fft.LANE_N):
            if candidate in used and candidate not in bins:
                bins.append(candidate)
                break
        lane -= 1
    bins = np.array(sorted(bins))
    mask = np.zeros(512, bool)
    mask[np.mod(bins, 512)] = True
    data = np.array([b for b in air.USED_BINS if b not in set(bins.tolist())])
    return dataclasses.replace(tables, pilot_bins=bins, pilot_mask=mask, data_bins=data)


def overrun_capture(dut, tables):
    """The long worst-case packet, then a short packet at ordinary settings, with their settings."""
    first, first_config = tc.worst_capture(lambda text: log(dut, text), tables, WORST, LONG_SYMBOLS, SEED)
    second_config = tp.settings(NUM_ANT, num_data=NEXT_SYMBOLS)
    second = tp.packet_capture(tables, NUM_ANT, second_config, SEED, packet=2, lead=600, tail=300)
    samples = tp.even(np.concatenate([first, tp.even(second)], axis=1))
    return samples, first_config, second_config


def check_plan(dut, expected, first_config):
    """Check that the model cuts the long packet after slips that hold issues and receives the next one whole."""
    assert len(expected.packets) == 2 and all(p.decision.ok for p in expected.packets), (
        f"overrun: the model decided {[p.decision.reason for p in expected.packets]}, needs two passing packets")
    long, short = expected.packets
    decision = long.decision
    theta_s = long.fall + first_config.timing.search_offset
    assert (decision.theta1, decision.p1) == (theta_s, theta_s + WORST.search_len - 1), (
        f"overrun: theta1 {decision.theta1} and p1 {decision.p1} are not the ends of the search from {theta_s}")
    assert long.cut is not None, f"overrun: the model issues all {len(long.windows)} windows of the long packet"
    issues = {window.issue for window in long.windows}
    holding = [cycle for cycle, _, _ in long.slips
               if cycle + 1 not in issues and (cycle + 2 in issues or cycle + 2 == long.cut[0])]
    early = [target for _, late, target in long.slips if not late]
    assert len(early) == len(long.slips) == len(holding), (
        f"overrun: {len(long.slips)} slips, {len(early)} early, {len(holding)} holding an issue")
    symbols = long.cut[1]
    assert 0 < symbols < LONG_SYMBOLS and len(long.beats) == 192 * symbols, (
        f"overrun: cut after {symbols} data symbols with {len(long.beats)} beats")
    assert short.cut is None and len(short.windows) == NEXT_SYMBOLS + 2, "overrun: the next packet is not whole"
    distances = tc.read_distances(long)
    assert max(distances) <= tc.READ_LIMIT, f"overrun: a window is read {max(distances)} pairs behind the write side"
    log(dut, f"model: {len(long.slips)} early slips each holding an issue, read distance {distances[0]} pairs at "
             f"LS1 and {max(distances)} at most, cut in cycle {long.cut[0]} after {symbols} data symbols, "
             f"{len(expected.beats)} beats in all")
    return symbols


async def wait_until_done(dut, cycles):
    """Wait for the end of a long stimulus in steps, reporting progress."""
    waited = 0
    while not int(dut.stim_done.value):
        assert waited <= cycles + STEP_CYCLES, f"overrun: stimulus not finished after {waited} cycles"
        await ClockCycles(dut.clk, STEP_CYCLES)
        waited += STEP_CYCLES
        if waited % (16 * STEP_CYCLES) == 0:
            log(dut, f"{waited} of {cycles} stimulus cycles, {int(dut.beat_count.value)} beats")


@cocotb.test()
async def overrun_cuts_long_packet_then_next_received(dut):
    """A CP 64 packet at the worst accepted timing settings with 300 ppm of sampling offset and slips that hold
    issues: the framer cuts it, its issued symbols come out with the early end on the last, ALIGN_OVERRUN and its
    counter report it, and the next packet is received bit for bit."""
    assert NUM_ANT == 1, f"the overrun test runs on the one-antenna build, this one has {NUM_ANT}"
    tables = holding_tables()
    samples, first_config, second_config = overrun_capture(dut, tables)
    expected = tp.expected_sequence(samples, tables, [first_config, second_config])
    symbols = check_plan(dut, expected, first_config)

    apb = await start(dut)
    await configure(dut, apb, tables, first_config)
    runner = Runner(dut, "overrun")
    valid, pairs = tp.stimulus(samples, BUILD_MASK)
    assert len(valid) <= HARNESS_CYCLES, f"overrun: {len(valid)} stimulus cycles exceed the harness"
    run_id = await runner.run((valid, pairs))

    # Commit the next packet's settings once the long packet has triggered
    for _ in range(len(valid)):
        await RisingEdge(dut.clk)
        if int(dut.agc_freeze.value):
            break
    assert int(dut.agc_freeze.value), "overrun: the long packet never triggered"
    await commit(apb, second_config)
    log(dut, "next packet's settings committed after the long packet's trigger")

    await wait_until_done(dut, len(valid))
    # Compare with the stream that the model's symbol buffer delivers, which carries the early-end mark
    await wait_beats(dut, len(expected.stream), DRAIN_MARGIN, "overrun")
    await quiet(dut, "overrun")
    beats = runner.beats(run_id)
    fail_on_beats(beats, expected.stream, "overrun")
    assert len(beats) == len(expected.stream), f"overrun: {len(beats)} beats, model {len(expected.stream)}"
    marks = [n for n, beat in enumerate(beats) if beat.early_end]
    assert marks == [192 * symbols - 1], f"overrun: early-end marks on beats {marks}"
    log(dut, f"{len(beats)} beats as the model, the early end on beat {marks[0]}")

    # Check the report of the cut and that nothing else was reported
    status = await apb.read_ok(REGS.REG_STATUS)
    cuts = await apb.read_ok(REGS.REG_CNT(REGS.CNT_ALIGN_OVERRUN))
    assert status & REGS.STATUS_ALIGN_OVERRUN and cuts == 1, f"overrun: STATUS {status:#x}, overrun counter {cuts}"
    assert not status & (REGS.STATUS_DROP | REGS.STATUS_EARLY_END_LOST), f"overrun: STATUS {status:#x}"
    assert int(dut.irq.value) == 1, "overrun: irq low with ALIGN_OVERRUN set and enabled"
    check_strobes(runner.events(run_id), expected.detections,
                  expected.false_triggers + expected.sync_failures + packets_entered(expected, samples.shape[1]),
                  "overrun")
    await check_results(apb, expected, "overrun")
    log(dut, "ALIGN_OVERRUN, its counter, strobes and the next packet's results match the model")
    await check_assertions(dut)
