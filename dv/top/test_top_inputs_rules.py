"""Input rules of the four-antenna receiver: masked saturation and disabled mismatches."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import top_packets as tp
from top_checks import (BUILD_MASK, DRAIN_MARGIN, check_results, check_strobes, commit, configure, fail_on_beats,
                        model_tables, packets_entered, quiet, run_and_check, table_words, wait_beats)
from top_env import NUM_ANT, REGS, Runner, check_assertions, start, wait_stimulus_done

SATURATION_GAINS = [3.0, 2.0, 6.0, 2.5]
SATURATION_MASKS = [0b0101, 0b1010]
QUIET_GAP = 1200
LEAD = 300
SHORT_SAMPLES = 1024
READ_LEAD = 300
DISABLED_MISMATCHES = 40
SETTLE_CYCLES = 64


def require_antennas():
    assert NUM_ANT == 4, f"the input rule tests need the four-antenna build, this one has {NUM_ANT}"


def received_one(expected, what):
    ok = [p for p in expected.packets if p.decision.ok]
    assert len(ok) == 1 and expected.beats, f"{what}: the model received {len(ok)} packets, the test needs 1"


async def read_saturation(apb):
    return [await apb.read_ok(REGS.REG_CNT(REGS.CNT_SAT(a))) for a in range(NUM_ANT)]


@cocotb.test()
async def saturation_masked_then_unmasked(dut):
    """Every antenna is overdriven in two packets. Antennas 1 and 3 are masked in the first and 0 and 2 in the
    second: a masked antenna's counter stays and an active one counts the model's saturated sample cycles."""
    require_antennas()
    tables = model_tables()
    first_mask, second_mask = SATURATION_MASKS
    assert first_mask ^ second_mask == BUILD_MASK and not first_mask & second_mask, (
        f"saturation: masks {first_mask:#06b} and {second_mask:#06b} must split the antennas")
    configs = []
    for mask in SATURATION_MASKS:
        config = tp.settings(NUM_ANT, num_data=1)
        config.ant_mask = mask
        configs.append(config)
    a = tp.even(tp.packet_capture(tables, NUM_ANT, configs[0], "top/masked-saturation", packet=1, tail=QUIET_GAP,
                                  profile="awgn"))
    b = tp.even(tp.packet_capture(tables, NUM_ANT, configs[1], "top/masked-saturation", packet=2, tail=300,
                                  profile="awgn"))

    # Overdrive both packets except the first one's last symbol, so that nothing saturates where the mask changes
    cut = LEAD + SHORT_SAMPLES + (configs[0].num_data + 1) * configs[0].period
    samples = np.concatenate([tp.overdrive(a[:, :cut], SATURATION_GAINS), a[:, cut:],
                              tp.overdrive(b, SATURATION_GAINS)], axis=1)
    expected = tp.expected_sequence(samples, tables, configs)
    ok = [p for p in expected.packets if p.decision.ok]
    assert len(ok) == 2 and expected.beats, f"saturation: the model received {len(ok)} packets, the test needs 2"
    end = ok[0].end // 2
    junction = a.shape[1] // 2
    assert cut < 2 * end and end + READ_LEAD + 200 < junction, (
        f"saturation: the first packet ends at pair {end}, outside pairs {cut // 2} to {junction - READ_LEAD - 200}")
    gap_counts = tp.saturated_counts(samples[:, cut:2 * junction], BUILD_MASK)
    assert not any(gap_counts), f"saturation: the first packet's last symbol or the gap saturates {gap_counts}"
    raw = [tp.saturated_counts(part, BUILD_MASK) for part in (samples[:, :cut], samples[:, cut:])]
    assert all(raw[0]) and all(raw[1]), f"saturation: an antenna never saturates in a packet ({raw})"
    after_first = tp.saturated_counts(samples[:, :cut], first_mask)
    after_second = [x + y for x, y in zip(after_first, tp.saturated_counts(samples[:, cut:], second_mask))]
    dut._log.info(f"saturation: saturated sample cycles on the ports {raw[0]} and {raw[1]}, model counts "
                  f"{after_first} after the first packet and {after_second} after the second")

    apb = await start(dut)
    await configure(dut, apb, tables, configs[0])
    runner = Runner(dut, "masked saturation")
    valid, pairs = tp.stimulus(samples, BUILD_MASK)
    run_id = await runner.run((valid, pairs))

    # Commit the second mask once the first packet has triggered
    for _ in range(len(valid)):
        await RisingEdge(dut.clk)
        if int(dut.agc_freeze.value):
            break
    assert int(dut.agc_freeze.value), "saturation: the first packet never triggered"
    await commit(apb, configs[1])
    dut._log.info(f"saturation: mask {second_mask:#06b} committed after the first trigger")

    # Read the counters in the quiet gap
    while int(dut.stim_cycles.value) < end + READ_LEAD:
        await ClockCycles(dut.clk, 16)
    seen = await read_saturation(apb)
    assert int(dut.stim_cycles.value) < junction, "saturation: the counters were read after the gap"
    assert seen == after_first, f"saturation: counters read {seen} after the first packet, model {after_first}"
    dut._log.info(f"saturation: counters {seen} after the first packet, antennas 1 and 3 held while masked")

    await wait_beats(dut, len(expected.beats), len(valid) + DRAIN_MARGIN, "saturation")
    await quiet(dut, "saturation")
    beats = runner.beats(run_id)
    fail_on_beats(beats, expected.beats, "saturation")
    assert len(beats) == len(expected.beats), f"saturation: {len(beats)} beats, model {len(expected.beats)}"
    check_strobes(runner.events(run_id), expected.detections,
                  expected.false_triggers + expected.sync_failures + packets_entered(expected, samples.shape[1]),
                  "saturation")
    await check_results(apb, expected, "saturation")
    seen = await read_saturation(apb)
    assert seen == after_second, f"saturation: counters read {seen} after the second packet, model {after_second}"
    dut._log.info(f"saturation: counters {seen} after the second packet, antennas 0 and 2 held while masked")
    await check_assertions(dut)


@cocotb.test()
async def valid_mismatch_only_while_enabled(dut):
    """Disagreeing valids with ENABLE clear change neither the counter nor VALID_MISMATCH. The same after
    enable are counted and flagged, and the packet that follows matches the model."""
    require_antennas()
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=1)
    samples = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/mismatch-enable"))
    expected = tp.expected_single(samples, tables, config)
    received_one(expected, "mismatch")
    rng = np.random.default_rng(701)

    # Load tables and settings and leave the receiver disabled
    apb = await start(dut)
    for address, value in table_words(tables).items():
        await apb.write_ok(address, value)
    await commit(apb, config)
    await apb.write_ok(REGS.REG_STATUS, REGS.STATUS_ALL)
    await apb.write_ok(REGS.REG_IRQ_EN, REGS.STATUS_VALID_MISMATCH)
    ctrl = await apb.read_ok(REGS.REG_CTRL)
    assert ctrl == 0, f"disabled mismatch: CTRL reads {ctrl:#x}, expected the receiver disabled"

    # Drive disagreeing valids between agreeing ones while disabled
    idle = tp.pairs_from_samples(tp.silence(NUM_ANT, 2 * 3 * DISABLED_MISMATCHES, 702))
    inserted = {pair: tp.mismatch_cycles(rng, BUILD_MASK, 1) for pair in range(1, 3 * DISABLED_MISMATCHES, 3)}
    stimulus = tp.insert_cycles(idle, inserted, BUILD_MASK, rng)
    disagreeing = sum(1 for v in stimulus[0] if v != BUILD_MASK and v != 0)
    assert disagreeing == DISABLED_MISMATCHES, f"disabled mismatch: {disagreeing} disagreeing cycles built"
    runner = Runner(dut, "mismatch")
    await runner.run(stimulus)
    await wait_stimulus_done(dut, len(stimulus[0]) + SETTLE_CYCLES)
    await ClockCycles(dut.clk, SETTLE_CYCLES)
    count = await apb.read_ok(REGS.REG_CNT(REGS.CNT_MISMATCH))
    status = await apb.read_ok(REGS.REG_STATUS)
    assert count == 0, f"disabled mismatch: counter reads {count} after {disagreeing} disagreeing cycles"
    assert not status & REGS.STATUS_VALID_MISMATCH, f"disabled mismatch: STATUS {status:#x} has VALID_MISMATCH"
    assert int(dut.irq.value) == 0, "disabled mismatch: irq high with the receiver disabled"
    dut._log.info(f"disabled mismatch: {disagreeing} disagreeing cycles, counter 0, VALID_MISMATCH clear")

    # Enable and place disagreements in the noise before the packet, as the model allows
    await apb.write_ok(REGS.REG_CTRL, REGS.CTRL_ENABLE)
    inserted = {30: tp.mismatch_cycles(rng, BUILD_MASK, 4), 60: [0] * 3, 90: tp.mismatch_cycles(rng, BUILD_MASK, 5)}
    mismatches = sum(1 for cycles in inserted.values() for v in cycles if v)
    stimulus = tp.insert_cycles(tp.pairs_from_samples(samples), inserted, BUILD_MASK, rng)
    dut._log.info(f"enabled mismatch: {mismatches} disagreeing cycles before the packet")
    await run_and_check(dut, apb, runner, samples, expected, "enabled mismatch", stimulus=stimulus,
                        mismatches=mismatches)
    assert int(dut.irq.value) == 1, "enabled mismatch: irq low with VALID_MISMATCH set and enabled"
    dut._log.info(f"enabled mismatch: counter {mismatches} and VALID_MISMATCH as the model")
    await check_assertions(dut)
