"""Antenna tests of the four-antenna receiver, checked against the reference model."""

import cocotb
import numpy as np

import top_packets as tp
from top_checks import (BUILD_MASK, configure, model_tables, reset_alone_then_mid_packet, run_and_check,
                        run_with_commit_after_trigger)
from top_env import NUM_ANT, REGS, Runner, check_assertions, start

DEAD_ANTENNA = 2
STUCK_ANTENNA = 1
STUCK_VALUE = 300 - 200j


def require_antennas():
    assert NUM_ANT == 4, f"the antenna tests need the four-antenna build, this one has {NUM_ANT}"


def masked_config(mask, **options):
    config = tp.settings(NUM_ANT, **options)
    config.ant_mask = mask
    return config


def received(expected, what, count=1):
    ok = [p for p in expected.packets if p.decision.ok]
    assert len(ok) == count and expected.beats, f"{what}: the model received {len(ok)} packets, the test needs {count}"


async def one_packet(dut, tables, config, samples, what, stimulus=None):
    expected = tp.expected_single(samples, tables, config)
    received(expected, what)
    dut._log.info(f"{what}: model events {expected.events}")
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    await run_and_check(dut, apb, Runner(dut, what), samples, expected, what, stimulus=stimulus)
    await check_assertions(dut)
    return apb


@cocotb.test()
async def dead_antenna_noise_unmasked(dut):
    """Antenna 2 carries only noise and stays in the mask: beats, strobes and results match the model."""
    require_antennas()
    tables = model_tables()
    config = masked_config(BUILD_MASK, num_data=3)
    samples = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/dead", dead=(DEAD_ANTENNA,)))
    await one_packet(dut, tables, config, samples, "dead antenna in the mask")


@cocotb.test()
async def dead_antenna_noise_masked(dut):
    """Antenna 2 carries only noise, is masked and toggles its valid at random: no mismatch, the model's beats."""
    require_antennas()
    tables = model_tables()
    mask = BUILD_MASK & ~(1 << DEAD_ANTENNA)
    config = masked_config(mask, num_data=3)
    samples = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/dead", dead=(DEAD_ANTENNA,)))

    # Toggle the masked antenna's valid, which the sample-cycle rule ignores
    valid, pairs = tp.stimulus(samples, mask)
    toggles = np.random.default_rng(501).random(len(valid)) < 0.5
    valid = valid | np.where(toggles, 1 << DEAD_ANTENNA, 0)
    await one_packet(dut, tables, config, samples, "dead antenna masked", stimulus=(valid, pairs))


@cocotb.test()
async def stuck_antenna_unmasked(dut):
    """Antenna 1 is stuck at one code and stays in the mask: a false trigger, then the packet, as the model says."""
    require_antennas()
    tables = model_tables()
    config = masked_config(BUILD_MASK, num_data=3)
    clean = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/stuck"))
    samples = tp.constant_antenna(clean, STUCK_ANTENNA, STUCK_VALUE)
    await one_packet(dut, tables, config, samples, "stuck antenna in the mask")


@cocotb.test()
async def stuck_antenna_masked(dut):
    """Antenna 1 is stuck at one code and masked: it is removed from every sum, beats match the model."""
    require_antennas()
    tables = model_tables()
    config = masked_config(BUILD_MASK & ~(1 << STUCK_ANTENNA), num_data=3)
    clean = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/stuck"))
    samples = tp.constant_antenna(clean, STUCK_ANTENNA, STUCK_VALUE)
    await one_packet(dut, tables, config, samples, "stuck antenna masked")


def mask_change_packets(tables):
    """All four antennas, then antennas 1 and 2 with 0 dead and 3 stuck, the second preamble right after the first packet."""
    first = masked_config(BUILD_MASK, num_data=2)
    second = masked_config(0b0110, num_data=3)
    a = tp.packet_capture(tables, NUM_ANT, first, "top/mask", packet=1)
    b = tp.packet_capture(tables, NUM_ANT, second, "top/mask", packet=2, lead=0, tail=300, dead=(0,))
    b = tp.constant_antenna(b, 3, STUCK_VALUE)
    samples = tp.even(np.concatenate([a, b], axis=1))
    return first, second, samples


@cocotb.test()
async def antenna_mask_change_back_to_back(dut):
    """All four antennas, then antennas 1 and 2 alone with 0 dead and 3 stuck, in back-to-back packets."""
    require_antennas()
    tables = model_tables()
    first, second, samples = mask_change_packets(tables)
    expected = tp.expected_sequence(samples, tables, [first, second])
    received(expected, "mask change", 2)
    await run_with_commit_after_trigger(dut, tables, samples, expected, first, second, 502, "mask change", [0, 2 * 192])
    await check_assertions(dut)


@cocotb.test()
async def antenna_mask_one_antenna(dut):
    """Antenna 2 alone in the mask, antenna 1 stuck and the masked valids toggling: a one-antenna packet."""
    require_antennas()
    tables = model_tables()
    mask = 1 << 2
    config = masked_config(mask, num_data=1)
    clean = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/one_antenna"))
    samples = tp.constant_antenna(clean, STUCK_ANTENNA, STUCK_VALUE)

    # Toggle the valids of the three masked antennas, which the sample-cycle rule ignores
    valid, pairs = tp.stimulus(samples, mask)
    toggles = np.random.default_rng(504).integers(0, 16, len(valid)) & (BUILD_MASK & ~mask)
    valid = valid | toggles
    await one_packet(dut, tables, config, samples, "one antenna in the mask", stimulus=(valid, pairs))


@cocotb.test()
async def antenna_mask_change_back_to_back_gaps_before_rearm(dut):
    """The same packets with the input idle in the three cycles before the re-arm: the mask still switches at the
    resume pair plus two, so the second trigger and every beat stay the model's."""
    require_antennas()
    tables = model_tables()
    first, second, samples = mask_change_packets(tables)
    expected = tp.expected_sequence(samples, tables, [first, second])
    received(expected, "mask change with gaps", 2)

    # Idle the ports after the pair that holds the first packet's last sample, up to the re-arm
    after_last = (expected.packets[0].end - 1) // 2 + 1
    trigger = expected.packets[1].trigger
    stimulus = tp.gapped(samples, BUILD_MASK, [(after_last, 3)], 504)

    # Check that a switch at the first pair after the idle cycles, which a switch by cycle gives, moves the trigger
    resume = expected.packets[0].rearm - tp.rx.INPUT_LATENCY
    by_cycle = [(0, first.ant_mask), (2 * after_last, second.ant_mask)]
    masked, metrics = tp.rx.prepare(samples, tables, second, by_cycle)
    moved = tp.rx.detect.detect(masked, tables.short_coef, second.detect, start=2 * resume, met=metrics).acquisition
    assert moved is not None and moved.trigger != trigger, (
        f"mask change with gaps: a switch at pair {after_last} leaves the second trigger at sample {trigger}")
    dut._log.info(f"mask change with gaps: three idle cycles before pair {after_last}, second trigger at sample "
                  f"{trigger}, at {moved.trigger} with a switch by cycle")
    await run_with_commit_after_trigger(dut, tables, samples, expected, first, second, 502, "mask change with gaps",
                                        [0, 2 * 192], stimulus=stimulus)
    await check_assertions(dut)


@cocotb.test()
async def saturated_samples_per_antenna(dut):
    """Antennas overdriven by different gains: saturation counted per antenna, output equal to the model's."""
    require_antennas()
    tables = model_tables()
    config = masked_config(BUILD_MASK, num_data=3)
    clean = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/saturate"))
    samples = tp.overdrive(clean, [8.0, 2.0, 1.0, 3.0])
    counts = tp.saturated_counts(samples, BUILD_MASK)
    assert counts[0] > counts[3] > counts[1] > 0 == counts[2], f"saturation: unexpected spread {counts}"
    dut._log.info(f"saturation: model counts {counts} saturated sample cycles")
    apb = await one_packet(dut, tables, config, samples, "saturation")
    seen = [await apb.read_ok(REGS.REG_CNT(REGS.CNT_SAT(a))) for a in range(4)]
    assert seen == counts, f"saturation: counters read {seen}, model {counts}"
    dut._log.info(f"saturation: counters {seen} match the model")


@cocotb.test()
async def valid_mismatch_counted(dut):
    """Cycles in which the valids of active antennas disagree are counted, flagged and skipped; all-low gaps are not."""
    require_antennas()
    tables = model_tables()
    config = masked_config(BUILD_MASK, num_data=3)
    samples = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/mismatch"))
    expected = tp.expected_single(samples, tables, config)
    received(expected, "mismatch")

    # Place disagreements and idle cycles in the noise before the packet, where they cannot move any output
    rng = np.random.default_rng(503)
    inserted = {20: tp.mismatch_cycles(rng, BUILD_MASK, 3), 45: [0] * 4, 70: tp.mismatch_cycles(rng, BUILD_MASK, 1),
                120: tp.mismatch_cycles(rng, BUILD_MASK, 6) + [0] * 2}
    mismatches = sum(1 for cycles in inserted.values() for v in cycles if v)
    stimulus = tp.insert_cycles(tp.pairs_from_samples(samples), inserted, BUILD_MASK, rng)
    dut._log.info(f"mismatch: {mismatches} disagreeing cycles in the first 150 pairs, packet from pair 150")
    apb = await start(dut)
    await configure(dut, apb, tables, config, irq_mask=REGS.STATUS_VALID_MISMATCH)
    await run_and_check(dut, apb, Runner(dut, "mismatch"), samples, expected, "mismatch", stimulus=stimulus,
                        mismatches=mismatches)
    assert int(dut.irq.value) == 1, "mismatch: irq low with VALID_MISMATCH set and enabled"
    await check_assertions(dut)


@cocotb.test()
async def reset_mid_packet(dut):
    """Reset alone and while a packet of three antennas streams out, then a clean packet."""
    require_antennas()
    tables = model_tables()
    await reset_alone_then_mid_packet(dut, tables, masked_config(0b1011, num_data=3), "top/reset4")
    await check_assertions(dut)
