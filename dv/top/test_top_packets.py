"""Packet tests through the whole receiver, checked against the reference model."""

import random

import cocotb
import numpy as np
from cocotb.handle import Force, Release
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

import top_packets as tp
from ck_model.enable import DRAIN_CYCLES
from top_env import (NUM_ANT, REGS, Apb, Runner, check_assertions, reset, start, unpack_lanes,
                     wait_stimulus_done)
from top_checks import (BUILD_MASK, DRAIN_MARGIN, QUIET_CYCLES, STATE_RUN, STATE_SEARCH, check_results, check_strobes,
                         collect_beats, configure, fail_on_beats, model_tables, packets_entered, quiet, release_reset,
                         reset_alone_then_mid_packet, run_and_check, run_with_commit_after_trigger, setting_words,
                         strobe_rises, wait_beats)


# Longest stall without a drop from any start, from the interface's stall bound table
STALL_BOUND = {0: 374, 1: 438}

# Longest stall that starts when a symbol becomes visible, two cycles more
STALL_BOUND_VISIBLE = {0: 376, 1: 440}


@cocotb.test()
async def harness_records_stream(dut):
    """The harness records exactly the beats a legal stream hands over under its ready pattern."""
    await start(dut)
    runner = Runner(dut, "harness")
    rng = random.Random(3)
    ready = [1 if rng.random() < 0.6 else 0 for _ in range(400)]
    run_id = await runner.run(ready=ready, ready_default=1)
    sent = []
    holding = False
    payload = (0, 0, 0)
    for _ in range(300):
        await FallingEdge(dut.clk)
        if not holding:
            valid = int(rng.random() < 0.7)
            payload = (rng.getrandbits(80), rng.getrandbits(1), rng.getrandbits(3))
        dut.m_axis_tvalid.value = Force(valid)
        dut.m_axis_tdata.value = Force(payload[0])
        dut.m_axis_tlast.value = Force(payload[1])
        dut.m_axis_tuser.value = Force(payload[2])
        await Timer(10, unit="ps")
        accepted = valid and int(dut.m_axis_tready.value)
        holding = valid and not accepted
        if accepted:
            sent.append(payload)
    await FallingEdge(dut.clk)
    for name in ("m_axis_tvalid", "m_axis_tdata", "m_axis_tlast", "m_axis_tuser"):
        getattr(dut, name).value = Release()
    await ClockCycles(dut.clk, 4)
    beats = runner.beats(run_id)
    recorded = [(sum(((lane[0] & 0xFFFF) | (lane[1] & 0xFFFF) << 16 | lane[2] << 32) << (40 * n)
                     for n, lane in enumerate(beat.lanes)), beat.last, beat.user) for beat in beats]
    assert len(sent) > 100, "too few beats accepted to check the harness"
    assert recorded == sent, f"harness recorded {len(recorded)} beats, {len(sent)} were handed over"
    assert all(unpack_lanes(p[0]) == b.lanes for p, b in zip(sent, beats))
    dut._log.info(f"harness: {len(sent)} forced beats recorded in order")
    await check_assertions(dut)


@cocotb.test()
async def single_packet_then_valid_low(dut):
    """One 3-symbol packet whose input stops after its last sample: every symbol must come out."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=3)
    samples = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/single"))
    expected = tp.expected_single(samples, tables, config)
    assert expected.beats, "the model received nothing from the test packet"
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    enabled_state = await apb.read_ok(REGS.REG_STATE)
    await run_and_check(dut, apb, Runner(dut, "single"), samples, expected, "single packet")
    assert enabled_state == STATE_SEARCH, f"STATE {enabled_state:#x} after enable, expected search"

    # Stay in run when the input stops before the re-arm index
    entered = packets_entered(expected, samples.shape[1]) == 1
    want = STATE_SEARCH if entered else STATE_RUN
    state = await apb.read_ok(REGS.REG_STATE)
    assert state == want, f"STATE {state:#x} after the packet, expected {want:#x}"
    await check_assertions(dut)


@cocotb.test()
async def input_gaps_and_random_ready(dut):
    """The same kind of packet with bursts of input gaps and a random tready gives the model's beats."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=3)
    samples = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/gaps", tail=300))
    expected = tp.expected_single(samples, tables, config)
    gaps = tp.gap_pattern(samples.shape[1], np.random.default_rng(101))
    dut._log.info(f"gaps: {int(gaps.sum())} gap cycles")
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    await run_and_check(dut, apb, Runner(dut, "gaps"), samples, expected, "gaps and random ready",
                        gaps=gaps, ready="random", seed=102)
    await check_assertions(dut)


@cocotb.test()
async def second_run_during_output(dut):
    """A run started in a cycle that hands over a beat of the previous run's packet loses no beat."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=3)
    a = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/second_run", packet=1))
    b = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/second_run", packet=2, lead=0, tail=300))
    samples = np.concatenate([a, b], axis=1)
    expected = tp.expected_single(samples, tables, config)
    assert len(expected.packets) == 2 and all(p.decision.ok for p in expected.packets), (
        "the model did not receive both test packets")
    first_beats = 192 * config.num_data
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    runner = Runner(dut, "second run")
    valid, pairs = tp.stimulus(samples, BUILD_MASK)
    split = a.shape[1] // 2

    # Stream the first packet, then wait for a beat of its second symbol
    first_run = await runner.run((valid[:split], pairs[:split]))
    await wait_stimulus_done(dut, split + 100)
    handed = False
    for _ in range(DRAIN_MARGIN):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.beat_count.value) >= 192 and int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value):
            handed = True
            break
    assert handed, "second run: the first packet's second symbol never reached the output"

    # Start the second packet's run at the edge that takes that beat
    second_run = await runner.run((valid[split:], pairs[split:]))
    start_cycle = runner.start_cycle(second_run)
    before = runner.beats(first_run)
    dut._log.info(f"second run: started at cycle {start_cycle}, {len(before)} beats in the first run")
    assert len(before) < first_beats, "second run: the first packet had left the output before the second run"
    want = len(expected.beats) - len(before)
    await wait_beats(dut, want, len(valid) - split + DRAIN_MARGIN, "second run")
    await quiet(dut, "second run")
    after = runner.beats(second_run)

    # Compare both runs' beats with the model as one stream
    beats = before + after
    fail_on_beats(beats, expected.beats, "second run")
    assert len(beats) == len(expected.beats), f"second run: {len(beats)} beats, model {len(expected.beats)}"
    assert before and before[-1].cycle == start_cycle, (
        f"second run: no beat recorded at the start cycle {start_cycle}, the case missed its edge")
    check_strobes(runner.events(first_run) + runner.events(second_run), expected.detections,
                  expected.false_triggers + expected.sync_failures + packets_entered(expected, samples.shape[1]),
                  "second run")
    await check_results(apb, expected, "second run")
    dut._log.info(f"second run: {len(before)} and {len(after)} beats match the model's {len(expected.beats)}")
    await check_assertions(dut)


@cocotb.test()
async def back_to_back_packets_new_settings(dut):
    """Two packets with no gap between them, CP 128 with 2 symbols then CP 64 with 3, settings changed between."""
    tables = model_tables()
    first = tp.settings(NUM_ANT, cp_long=1, num_data=2, nc=40, backoff=24)
    second = tp.settings(NUM_ANT, cp_long=0, num_data=3, nc=48, backoff=8)
    a = tp.packet_capture(tables, NUM_ANT, first, "top/b2b", packet=1)
    b = tp.packet_capture(tables, NUM_ANT, second, "top/b2b", packet=2, lead=0, tail=300)
    samples = tp.even(np.concatenate([a, b], axis=1))
    expected = tp.expected_sequence(samples, tables, [first, second])
    assert len(expected.packets) == 2 and all(p.decision.ok for p in expected.packets), (
        "the model did not receive both test packets")
    await run_with_commit_after_trigger(dut, tables, samples, expected, first, second, 201, "back to back",
                                        [0, 2 * 192], [2 * 192 - 1, 5 * 192 - 1])
    await check_assertions(dut)


@cocotb.test()
async def six_symbols_one_nco_correction(dut):
    """A 6-symbol packet lands the channel estimator's correction on its last window and drops the tracker's."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=6)
    samples = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/one_correction"))
    expected = tp.expected_single(samples, tables, config)
    assert len(expected.packets) == 1 and expected.packets[0].decision.ok, "the model did not receive the packet"

    # Require one accepted correction at the last window and a later one discarded
    packet = expected.packets[0]
    last_window = config.num_data + 1
    landed = [c.landing for c in packet.corrections if c.accepted]
    dropped = [c.landing for c in packet.corrections if not c.accepted]
    versions = [w.version for w in packet.windows]
    changes = sum(1 for k in range(1, len(versions)) if versions[k] != versions[k - 1])
    assert landed == [last_window] and changes == 1 and versions[-1] != versions[0], (
        f"one correction: the model lands corrections at {landed} with window versions {versions}")
    assert dropped and min(dropped) > last_window, f"one correction: the model drops corrections at {dropped}"
    dut._log.info(f"one correction: model lands one at window {last_window}, drops those for windows {dropped}")

    apb = await start(dut)
    await configure(dut, apb, tables, config)
    await run_and_check(dut, apb, Runner(dut, "one correction"), samples, expected, "one correction")
    await check_assertions(dut)


async def stall_run(runner, samples, stall):
    """Stream a capture with tready low for stall cycles from the first tvalid."""
    valid, pairs = tp.stimulus(samples, BUILD_MASK)
    run_id = await runner.run((valid, pairs), [0] * stall, ready_default=1, ready_on_valid=True)
    return run_id, len(valid)


@cocotb.test()
async def long_stall_drops_packet(dut):
    """A 1,200-cycle stall drops the packet, marks the early end, interrupts, and the next packet is clean."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=3)
    a = tp.packet_capture(tables, NUM_ANT, config, "top/drop", packet=1, tail=1200)
    b = tp.packet_capture(tables, NUM_ANT, config, "top/drop", packet=2, tail=300)
    samples = tp.even(np.concatenate([a, b], axis=1))
    expected = tp.expected_single(samples, tables, config)
    assert len(expected.packets) == 2, "the model did not receive both test packets"
    first_beats = 192 * config.num_data
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    runner = Runner(dut, "drop")
    run_id, cycles = await stall_run(runner, samples, 1200)

    # Expect two whole symbols of the first packet, the second marked as early end
    kept = 2 * 192
    want = [dict(beat) for beat in expected.beats[:kept]] + expected.beats[first_beats:]
    want[kept - 1]["early_end"] = True
    await collect_beats(dut, runner, run_id, want, cycles, "drop")

    # Check the drop report and the interrupt
    status = await apb.read_ok(REGS.REG_STATUS)
    drops = await apb.read_ok(REGS.REG_CNT(REGS.CNT_DROP))
    assert status & REGS.STATUS_DROP and drops == 1, f"drop: STATUS {status:#x}, drop counter {drops}"
    assert not status & REGS.STATUS_EARLY_END_LOST, "drop: EARLY_END_LOST set although a beat could be marked"
    irq_rises = strobe_rises(runner.events(run_id), "irq")
    assert irq_rises, "drop: no interrupt"
    assert int(dut.irq.value) == 1, "drop: irq low with DROP set and enabled"
    await check_assertions(dut)


def beat_positions(pilot_bins):
    """Pass cycle in which each beat of a symbol is complete, from the equalizer's pass order."""
    pilots = {int(b) for b in pilot_bins}
    positions = []
    count = 0
    for c in range(201):
        for k in (2 * c - 200, 2 * c - 199):
            if k != 0 and abs(k) <= 200 and k not in pilots:
                count += 1
                if count % 2 == 0:
                    positions.append(c)
    return positions


def stall_bound(cp_long, pilot_bins):
    """Longest stall without a drop, 2T - 2 - (a(191) - a(2)), checked against the stated table."""
    period = 320 if cp_long else 288
    positions = beat_positions(pilot_bins)
    assert len(positions) == 192, f"the pilot table gives {len(positions)} beats per symbol"
    bound = 2 * period - 2 - (positions[191] - positions[2])
    assert bound == STALL_BOUND_VISIBLE[cp_long], (
        f"stall bound {bound} from the formula differs from the stated {STALL_BOUND_VISIBLE[cp_long]} for this "
        "pilot table")
    return bound


async def stall_case(dut, runner, tables, config, samples, ready, what, count, rest=QUIET_CYCLES):
    """Reset, configure and stream one capture under an absolute ready pattern until count beats and rest idle cycles.

    Returns the beats, STATUS and the run's start cycle.
    """
    await reset(dut)
    apb = Apb(dut)
    await configure(dut, apb, tables, config)
    valid, pairs = tp.stimulus(samples, BUILD_MASK)
    run_id = await runner.run((valid, pairs), ready, ready_default=1)
    await wait_beats(dut, count, len(valid) + DRAIN_MARGIN, what)
    if rest:
        before = int(dut.beat_count.value)
        await ClockCycles(dut.clk, rest)
        after = int(dut.beat_count.value)
        assert after == before, f"{what}: {after - before} unexpected beats after the expected ones"
    status = await apb.read_ok(REGS.REG_STATUS)
    return runner.beats(run_id), status, runner.start_cycle(run_id)


async def stall_cases(dut, cp_long, origin, drop):
    """A stall of the bound, or one cycle more, at one CP from the visible cycle or the first tvalid."""
    tables = model_tables()
    await start(dut)
    runner = Runner(dut, "stall")
    cp = 128 if cp_long else 64
    config = tp.settings(NUM_ANT, cp_long=cp_long, num_data=3)
    bound = stall_bound(cp_long, tables.pilot_bins)
    samples = tp.even(tp.packet_capture(tables, NUM_ANT, config, f"top/bound{cp}", tail=200))
    expected = tp.expected_single(samples, tables, config)

    # Find when the first symbol becomes visible with tready high, from the first beat of a free run
    beats, _, start_cycle = await stall_case(dut, runner, tables, config, samples, None, f"CP {cp} free run", 1, 0)
    assert beats, f"CP {cp}: no beats without a stall"

    # Index the ready pattern by cycle: entry i drives the cycle that ends at edge start + i + 1
    first_valid = beats[0].cycle - start_cycle - 1
    visible = first_valid - 2
    dut._log.info(f"CP {cp}: bound {bound}, first beat presented in pattern cycle {first_valid}")

    # Stall from the visible cycle or the first tvalid
    begin, length = (visible, bound) if origin == "visible" else (first_valid, STALL_BOUND[cp_long])
    length += int(drop)
    what = f"CP {cp} stall {length} from {origin}"
    if drop:
        want = [dict(beat) for beat in expected.beats[:2 * 192]]
        want[-1]["early_end"] = True
    else:
        want = expected.beats

    # Wait two symbol periods after a drop, in which a kept third symbol would have come out
    ready = [1] * begin + [0] * length
    beats, status, _ = await stall_case(dut, runner, tables, config, samples, ready, what, len(want),
                                        config.period if drop else QUIET_CYCLES)
    problems = []
    if bool(status & REGS.STATUS_DROP) != drop:
        problems.append(f"DROP {'set' if status & REGS.STATUS_DROP else 'clear'}, expected "
                        f"{'set' if drop else 'clear'}")
    if len(beats) != len(want):
        problems.append(f"{len(beats)} beats, expected {len(want)}")
    problems += tp.compare_beats(beats, want)
    assert not problems, f"{what}: {len(problems)} problems, first: {problems[0]}"
    dut._log.info(f"{what}: {'dropped as stated' if drop else 'nothing lost'}")
    await check_assertions(dut)


@cocotb.test()
async def stall_at_stated_bound_cp64_visible(dut):
    """At CP 64 a stall of the stated bound from the visible cycle loses nothing."""
    await stall_cases(dut, 0, "visible", False)


@cocotb.test()
async def stall_past_stated_bound_cp64_visible(dut):
    """At CP 64 a stall one cycle past the stated bound from the visible cycle drops the packet and marks the early end."""
    await stall_cases(dut, 0, "visible", True)


@cocotb.test()
async def stall_at_stated_bound_cp64_first_tvalid(dut):
    """At CP 64 a stall of the stated bound from the first tvalid loses nothing."""
    await stall_cases(dut, 0, "first tvalid", False)


@cocotb.test()
async def stall_past_stated_bound_cp64_first_tvalid(dut):
    """At CP 64 a stall one cycle past the stated bound from the first tvalid drops the packet and marks the early end."""
    await stall_cases(dut, 0, "first tvalid", True)


@cocotb.test()
async def stall_at_stated_bound_cp128_visible(dut):
    """At CP 128 a stall of the stated bound from the visible cycle loses nothing."""
    await stall_cases(dut, 1, "visible", False)


@cocotb.test()
async def stall_past_stated_bound_cp128_visible(dut):
    """At CP 128 a stall one cycle past the stated bound from the visible cycle drops the packet and marks the early end."""
    await stall_cases(dut, 1, "visible", True)


@cocotb.test()
async def stall_at_stated_bound_cp128_first_tvalid(dut):
    """At CP 128 a stall of the stated bound from the first tvalid loses nothing."""
    await stall_cases(dut, 1, "first tvalid", False)


@cocotb.test()
async def stall_past_stated_bound_cp128_first_tvalid(dut):
    """At CP 128 a stall one cycle past the stated bound from the first tvalid drops the packet and marks the early end."""
    await stall_cases(dut, 1, "first tvalid", True)


@cocotb.test()
async def enable_cleared_mid_packet(dut):
    """Clearing enable in mid-packet stops output at a symbol edge under the early-end rule, and the next packet is clean."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=4)
    first = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/disable", packet=1))
    expected_first = tp.expected_single(first, tables, config)
    assert expected_first.packets and expected_first.packets[0].decision.ok, "the model did not receive the packet"
    stop = expected_first.packets[0].decision.start + 5 * config.period
    stop -= stop % 2
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    runner = Runner(dut, "disable")

    # Stop the input inside data symbol 3, then clear enable after the first symbol is out
    valid, pairs = tp.stimulus(first[:, :stop], BUILD_MASK)
    ready = tp.random_ready(len(valid) + DRAIN_MARGIN, np.random.default_rng(301), probability=0.5)
    run_id = await runner.run((valid, pairs), ready)
    seen = await wait_beats(dut, 192 + 40, len(valid) + DRAIN_MARGIN, "disable")
    assert seen >= 192 + 40, f"disable: only {seen} beats came out, the packet never reached the output"
    await apb.write_ok(REGS.REG_CTRL, 0)
    disable_cycle = int(dut.cycle.value)
    await ClockCycles(dut.clk, QUIET_CYCLES)
    state = await apb.read_ok(REGS.REG_STATE)
    assert state == 0, f"disable: STATE {state:#x}, expected idle"

    # Expect a prefix of whole symbols, its newest beat marked unless the loss was reported
    beats = runner.beats(run_id)
    assert beats and len(beats) % 192 == 0, f"disable: {len(beats)} beats delivered, not whole symbols"
    want = [dict(beat) for beat in expected_first.beats[:len(beats)]]
    status = await apb.read_ok(REGS.REG_STATUS)
    lost = bool(status & REGS.STATUS_EARLY_END_LOST)
    want[-1]["early_end"] = not lost
    fail_on_beats(beats, want, "disable")
    check_strobes(runner.events(run_id), 1, 1, "disable")
    dut._log.info(f"disable at cycle {disable_cycle}: {len(beats)} beats, early end "
                  f"{'reported lost' if lost else 'marked'}")

    # Enable again and receive a fresh packet
    second = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/disable", packet=2, tail=300))
    base = 2 * len(valid)
    expected = tp.expected_single(np.concatenate([np.zeros((NUM_ANT, base), second.dtype), second], axis=1),
                                  tables, config)
    # Enable again once the drain after the disable is over, so the packet finds the search open
    await ClockCycles(dut.clk, DRAIN_CYCLES)
    await apb.write_ok(REGS.REG_CTRL, REGS.CTRL_ENABLE)
    run_id = await runner.run(tp.stimulus(second, BUILD_MASK))
    await collect_beats(dut, runner, run_id, expected.beats, second.shape[1] // 2, "after disable")
    await check_assertions(dut)


@cocotb.test()
async def enable_cleared_between_symbols(dut):
    """Clearing enable after the first symbol has gone out and before the second is visible reports the lost mark."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=3)
    samples = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/disable-lost"))
    expected = tp.expected_single(samples, tables, config)
    assert len(expected.beats) == 3 * 192, f"disable between symbols: the model gave {len(expected.beats)} beats"
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    runner = Runner(dut, "disable-lost")

    # Clear enable in the cycle after the first symbol's last beat, with tready always high
    valid, pairs = tp.stimulus(samples, BUILD_MASK)
    run_id = await runner.run((valid, pairs))
    await wait_beats(dut, 150, len(valid) + DRAIN_MARGIN, "disable between symbols")
    for _ in range(DRAIN_MARGIN):
        await RisingEdge(dut.clk)
        if int(dut.beat_count.value) >= 192:
            break
    await apb.write_ok(REGS.REG_CTRL, 0)
    disable_cycle = int(dut.cycle.value)
    await ClockCycles(dut.clk, config.period)

    # Expect the first symbol unmarked, because its newest beat was already presented
    beats = runner.beats(run_id)
    assert len(beats) == 192, f"disable between symbols: {len(beats)} beats delivered, expected 192"
    fail_on_beats(beats, expected.beats[:192], "disable between symbols")
    status = await apb.read_ok(REGS.REG_STATUS)
    assert status & REGS.STATUS_EARLY_END_LOST, f"disable between symbols: STATUS {status:#x} without EARLY_END_LOST"
    assert not status & REGS.STATUS_DROP, f"disable between symbols: STATUS {status:#x} with DROP"
    state = await apb.read_ok(REGS.REG_STATE)
    assert state == 0, f"disable between symbols: STATE {state:#x}, expected idle"
    check_strobes(runner.events(run_id), 1, 1, "disable between symbols")
    dut._log.info(f"disable between symbols at cycle {disable_cycle}: 192 beats unmarked, EARLY_END_LOST set")
    await check_assertions(dut)


@cocotb.test()
async def enable_cleared_in_acquisition_and_fine_search(dut):
    """Clearing enable in acquisition and in fine search releases the gain, returns to idle and loses no later packet."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=3)
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    runner = Runner(dut, "disable-acquire")
    streamed = 0

    # Clear enable once the sequencer shows each state, then enable again
    for index, (code, name) in enumerate(((2, "acquisition"), (3, "fine search"))):
        packet = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/disable-acquire", packet=index + 1))
        valid, pairs = tp.stimulus(packet, BUILD_MASK)
        run_id = await runner.run((valid, pairs))
        for _ in range(len(valid)):
            state = await apb.read_ok(REGS.REG_STATE)
            if state >> REGS.STATE_SEQ_SHIFT == code:
                break
        else:
            assert False, f"disable in {name}: STATE never showed state {code}"
        await apb.write_ok(REGS.REG_CTRL, 0)
        await ClockCycles(dut.clk, QUIET_CYCLES)
        state = await apb.read_ok(REGS.REG_STATE)
        assert state == 0, f"disable in {name}: STATE {state:#x}, expected idle"
        while not int(dut.stim_done.value):
            await ClockCycles(dut.clk, 64)
        assert not runner.beats(run_id), f"disable in {name}: beats came out of a packet disabled before its decision"
        check_strobes(runner.events(run_id), 1, 1, f"disable in {name}")
        dut._log.info(f"disable in {name}: gain released, STATE idle, no beat")
        streamed += 2 * len(valid)
        await apb.write_ok(REGS.REG_CTRL, REGS.CTRL_ENABLE)

    # Receive a fresh packet
    after = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/disable-acquire", packet=3, tail=300))
    expected = tp.expected_single(np.concatenate([np.zeros((NUM_ANT, streamed), after.dtype), after], axis=1),
                                  tables, config)
    assert expected.packets and expected.packets[0].decision.ok, "the model did not receive the packet after the disables"
    run_id = await runner.run(tp.stimulus(after, BUILD_MASK))
    await collect_beats(dut, runner, run_id, expected.beats, after.shape[1] // 2, "after disable in fine search")
    await check_assertions(dut)


@cocotb.test()
async def reset_mid_acquisition_and_fine_search(dut):
    """A reset in acquisition and in fine search silences the receiver, and a packet after it matches the model."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=3)
    apb = await start(dut)
    runner = Runner(dut, "reset-acquire")

    # Reset once the sequencer shows each state
    for index, (code, name) in enumerate(((2, "acquisition"), (3, "fine search"))):
        await configure(dut, apb, tables, config)
        packet = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/reset-acquire", packet=index + 1))
        run_id = await runner.run(tp.stimulus(packet, BUILD_MASK))
        for _ in range(packet.shape[1]):
            state = await apb.read_ok(REGS.REG_STATE)
            if state >> REGS.STATE_SEQ_SHIFT == code:
                break
        else:
            assert False, f"reset in {name}: STATE never showed state {code}"
        _, release_cycle = await release_reset(dut)
        for address in (REGS.REG_CTRL, REGS.REG_STATE, REGS.REG_STATUS):
            value = await apb.read_ok(address)
            assert value == 0, f"reset in {name}: {address:#05x} reads {value:#x} after reset"
        while not int(dut.stim_done.value):
            await ClockCycles(dut.clk, 64)
        await ClockCycles(dut.clk, QUIET_CYCLES)
        events = [e for e in runner.events(run_id) if e[0] > release_cycle]
        assert not runner.beats(run_id), f"reset in {name}: beats came out of a packet reset before its decision"
        assert not events, f"reset in {name}: strobes after reset with the receiver disabled: {events}"
        dut._log.info(f"reset in {name}: nothing left after reset")

    # Reset once more so that the next packet starts at sample 0, then receive it
    await release_reset(dut)
    after = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/reset-acquire", packet=3, tail=300))
    expected = tp.expected_single(after, tables, config)
    await configure(dut, apb, tables, config)
    await run_and_check(dut, apb, runner, after, expected, "after reset in fine search")
    await check_assertions(dut)


@cocotb.test()
async def reset_mid_packet(dut):
    """Reset alone and while a packet streams out: registers and tables clear, the next packet is clean."""
    tables = model_tables()
    await reset_alone_then_mid_packet(dut, tables, tp.settings(NUM_ANT, num_data=3), "top/reset")
    await check_assertions(dut)


@cocotb.test()
async def refused_commit_keeps_old_set(dut):
    """After CP 128, Nc 48, back-off 64 is committed, CP 64 alone is refused and the next packet still runs at CP 128."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, cp_long=1, num_data=2, nc=48, backoff=64, length=256)
    samples = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/refused", tail=300))
    expected = tp.expected_single(samples, tables, config)
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    words = setting_words(config)
    await apb.write_ok(REGS.REG_PKT, words[REGS.REG_PKT] & ~REGS.PKT_CP_LONG)
    await apb.write_ok(REGS.REG_COMMIT, REGS.COMMIT_COMMIT)
    status = await apb.read_ok(REGS.REG_STATUS)
    assert status & REGS.STATUS_CFG_ERR, "CP 64 with Nc 48 and back-off 64 was accepted"
    await apb.write_ok(REGS.REG_STATUS, REGS.STATUS_CFG_ERR)
    await run_and_check(dut, apb, Runner(dut, "refused"), samples, expected, "old set kept")
    await check_assertions(dut)


@cocotb.test()
async def input_counters_and_state(dut):
    """Saturation counting per sample cycle, no counting while disabled, and the harness drives the ports as written."""
    rng = np.random.default_rng(401)
    cycles = 400
    parts = rng.integers(-1500, 1500, size=(cycles, NUM_ANT, 4))
    full = rng.random((cycles, NUM_ANT)) < 0.2
    for cycle, antenna in zip(*np.nonzero(full)):
        parts[cycle, antenna, rng.integers(0, 4)] = rng.choice([-2048, 2047])
    near = rng.random((cycles, NUM_ANT)) < 0.2
    for cycle, antenna in zip(*np.nonzero(near & ~full)):
        parts[cycle, antenna, rng.integers(0, 4)] = rng.choice([-2047, 2046])
    valid = np.where(rng.random(cycles) < 0.8, BUILD_MASK, 0)
    apb = await start(dut)
    runner = Runner(dut, "counters")

    # Stream while disabled, which must count nothing
    await runner.run((valid, parts))
    await ClockCycles(dut.clk, cycles + 10)
    for a in range(4):
        value = await apb.read_ok(REGS.REG_CNT(REGS.CNT_SAT(a)))
        assert value == 0, f"saturation counter {a} counted {value} while disabled"

    # Enable with the model's tables and stream again, sampling the ports on the way
    tables = model_tables()
    config = tp.settings(NUM_ANT)
    await configure(dut, apb, tables, config)
    await runner.run((valid, parts))
    for cycle in range(cycles):
        await ReadOnly()
        seen_valid = int(dut.ant_valid.value)
        assert seen_valid == int(valid[cycle]), f"harness drove valid {seen_valid:#x} in stimulus cycle {cycle}"
        if cycle % 37 == 0:
            for a in range(NUM_ANT):
                word = (int(dut.ant_data.value) >> (48 * a)) & ((1 << 48) - 1)
                want = sum((int(v) & 0xFFF) << (12 * k) for k, v in enumerate(parts[cycle, a]))
                assert word == want, f"harness drove antenna {a} pair {word:#014x}, expected {want:#014x}"
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 10)
    for a in range(4):
        want = int(np.sum(full[:, a] & (valid != 0))) if a < NUM_ANT else 0
        value = await apb.read_ok(REGS.REG_CNT(REGS.CNT_SAT(a)))
        assert value == want, f"saturation counter {a} reads {value}, expected {want}"
    mismatches = await apb.read_ok(REGS.REG_CNT(REGS.CNT_MISMATCH))
    assert mismatches == 0, f"valid mismatch counter {mismatches} with agreeing valids"

    # Clear one counter
    await apb.write_ok(REGS.REG_CNT_CLEAR, 1 << REGS.CNT_SAT(0))
    assert await apb.read_ok(REGS.REG_CNT(REGS.CNT_SAT(0))) == 0, "CNT_CLEAR left the saturation counter"
    state = await apb.read_ok(REGS.REG_STATE)
    assert state == STATE_SEARCH, f"STATE {state:#x} while enabled with no packet, expected search"
    dut._log.info("counters: saturation counted per sample cycle, harness ports checked")
    await check_assertions(dut)
