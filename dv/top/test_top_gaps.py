"""Input gap and slip tests through the whole receiver, checked against the reference model."""

import cocotb
import numpy as np

import top_packets as tp
from top_checks import BUILD_MASK, configure, model_tables, reset_alone_then_mid_packet, run_and_check
from top_env import NUM_ANT, Runner, check_assertions, start

LEAD = 300
TAIL = 300
SHORT_PAIRS = 512
SLIP_PPM = 400
SLIP_SYMBOLS = 12

# A sampling offset at which the first slip and the tracker's first NCO correction land on one window
SLIP_WITH_CORRECTION_PPM = 150

# Keep the input running until the tracker's late events, which follow the packet's last sample
LONG_TAIL = 2400


def sections(config, base=0, lead=LEAD):
    """First pair of the short section, LS1, LS2 and the data of a packet whose capture starts at pair base."""
    short = base + lead // 2
    ls1 = short + SHORT_PAIRS
    ls2 = ls1 + config.period // 2
    return {"short": short, "ls1": ls1, "ls2": ls2, "data": ls2 + config.period // 2}


def two_packets(tables, config, seed):
    """Two packets with their own channels, each with noise before and after it."""
    a = tp.packet_capture(tables, NUM_ANT, config, seed, packet=1, lead=LEAD, tail=TAIL)
    b = tp.packet_capture(tables, NUM_ANT, config, seed, packet=2, lead=LEAD, tail=TAIL)
    samples = tp.even(np.concatenate([tp.even(a), b], axis=1))
    expected = tp.expected_single(samples, tables, config)
    received(expected, seed, 2)
    return samples, expected, tp.even(a).shape[1] // 2


def received(expected, what, count):
    ok = [p for p in expected.packets if p.decision.ok]
    assert len(ok) == count and expected.beats, f"{what}: the model received {len(ok)} packets, the test needs {count}"


def check_inside(gaps, first, end, what):
    for pair, length in gaps:
        assert first <= pair < end, f"{what}: gap at pair {pair} lies outside pairs {first} to {end - 1}"


async def gap_run(dut, tables, config, samples, expected, gaps, what, seed, ready=None):
    """Stream a capture with gaps and compare with the model's output for the same samples without gaps."""
    total = sum(length for _, length in gaps)
    dut._log.info(f"{what}: {len(gaps)} gaps of {sorted(length for _, length in gaps)} cycles, {total} in all, "
                  f"at pairs {sorted(pair for pair, _ in gaps)}")
    stimulus = tp.gapped(samples, BUILD_MASK, gaps, seed)
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    await run_and_check(dut, apb, Runner(dut, what), samples, expected, what, stimulus=stimulus, ready=ready,
                        seed=seed)
    await check_assertions(dut)


async def section_gaps(dut, section, offsets, seed):
    """Gaps at chosen offsets into one section of each of two packets."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=3)
    samples, expected, second = two_packets(tables, config, f"top/gaps-{section}")
    gaps = []
    for base, chosen in zip((0, second), offsets):
        bounds = sections(config, base)
        end = {"short": bounds["ls1"], "ls1": bounds["ls2"], "ls2": bounds["data"]}[section]
        placed = [(bounds[section] + offset, length) for offset, length in chosen]
        check_inside(placed, bounds[section], end, f"{section} gaps")
        gaps += placed
    await gap_run(dut, tables, config, samples, expected, gaps, f"{section} gaps", seed)


def slip_packet(tables, ppm, seed, tail=TAIL):
    """A 12-symbol packet whose sampling offset makes the tracker slip and correct the NCO."""
    config = tp.settings(NUM_ANT, num_data=SLIP_SYMBOLS)
    samples = tp.even(tp.packet_capture(tables, NUM_ANT, config, seed, ppm=ppm, tail=tail))
    expected = tp.expected_single(samples, tables, config)
    received(expected, seed, 1)
    return config, samples, expected


@cocotb.test()
async def gaps_in_short_section(dut):
    """Gaps of 1 to 300 cycles in the short section, some just after the accumulation end: the model's beats."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=3)
    samples, expected, second = two_packets(tables, config, "top/gaps-short")
    first, second_marks = tp.event_cycles(expected)

    # Place gaps from the section start, after the trigger, after the accumulation end and before the plateau fall
    gaps = [(sections(config)["short"] + 20, 1), (first["trigger"] + 20, 300), (first["acc_end"] + 20, 5),
            (first["acc_end"] + 46, 3),
            (second_marks["trigger"] - 10, 64), (second_marks["acc_end"] + 3, 40),
            (second_marks["acc_end"] + 47, 150), (second_marks["fall"] - 40, 7)]
    check_inside(gaps[:4], sections(config)["short"], sections(config)["ls1"], "short section gaps")
    check_inside(gaps[4:], sections(config, second)["short"], sections(config, second)["ls1"], "short section gaps")
    await gap_run(dut, tables, config, samples, expected, gaps, "short section gaps", 601)


@cocotb.test()
async def gaps_in_ls1(dut):
    """Gaps of 1 to 300 cycles inside LS1 of two packets: the model's beats for the same samples."""
    await section_gaps(dut, "ls1", (((5, 2), (60, 300)), ((20, 1), (200, 150))), 602)


@cocotb.test()
async def gaps_in_ls2(dut):
    """Gaps of 1 to 300 cycles inside LS2 of two packets: the model's beats for the same samples."""
    await section_gaps(dut, "ls2", (((3, 1), (100, 300)), ((40, 37), (250, 5))), 603)


@cocotb.test()
async def gaps_across_timing_decision(dut):
    """A 1-cycle gap at the fine-timing decision of one packet and a 300-cycle gap across that of the next."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=3)
    samples, expected, _ = two_packets(tables, config, "top/gaps-decision")
    first, second = tp.event_cycles(expected)
    gaps = [(first["decision"], 1), (second["decision"] - 150, 300)]
    await gap_run(dut, tables, config, samples, expected, gaps, "decision gaps", 604)


@cocotb.test()
async def gaps_across_pilot_correction(dut):
    """A 300-cycle gap across the first NCO correction of the pilot tracker and a 1-cycle gap at the second."""
    tables = model_tables()
    config, samples, expected = slip_packet(tables, -SLIP_PPM, "top/gaps-correction", LONG_TAIL)
    corrections = tp.event_cycles(expected)[0]["corrections"]
    assert len(corrections) >= 2, f"correction gaps: the model's tracker corrects only at {corrections}"
    gaps = [(corrections[0] - 150, 300), (corrections[1], 1)]
    await gap_run(dut, tables, config, samples, expected, gaps, "correction gaps", 605)


@cocotb.test()
async def gaps_across_slip(dut):
    """A 1-cycle gap at a slip request and a 300-cycle gap across the issue of a slipped window."""
    tables = model_tables()
    config, samples, expected = slip_packet(tables, SLIP_PPM, "top/gaps-slip", LONG_TAIL)
    mark = tp.event_cycles(expected)[0]
    assert mark["slip_requests"] and mark["slipped_issues"], "slip gaps: the model's packet has no slip"
    gaps = [(mark["slip_requests"][0], 1), (mark["slipped_issues"][0] - 150, 300)]
    await gap_run(dut, tables, config, samples, expected, gaps, "slip gaps", 606)


@cocotb.test()
async def gaps_between_back_to_back_packets(dut):
    """Gaps of 5, 300 and 1 cycles where one packet ends and the next begins with no noise between them."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=3)
    a = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/gaps-b2b", packet=1))
    b = tp.packet_capture(tables, NUM_ANT, config, "top/gaps-b2b", packet=2, lead=0, tail=TAIL)
    samples = tp.even(np.concatenate([a, b], axis=1))
    expected = tp.expected_single(samples, tables, config)
    received(expected, "back-to-back gaps", 2)
    junction = a.shape[1] // 2
    rearm = tp.event_cycles(expected)[0]["rearm"]
    gaps = [(junction - 8, 5), (junction, 300), (rearm + 2, 1)]
    await gap_run(dut, tables, config, samples, expected, gaps, "back-to-back gaps", 607, ready="random")


async def slip_then_correction(dut, ppm, late, what):
    """A slip in mid-packet followed by a landed NCO correction, without gaps, bit for bit."""
    tables = model_tables()
    config, samples, expected = slip_packet(tables, ppm, f"top/slip{ppm:+d}")
    packet = expected.packets[0]
    slipped = [w.start for w in packet.windows if w.slip]
    directions = {bool(is_late) for _, is_late, _ in packet.slips}
    later = [boundary for boundary, _ in packet.changes if slipped and boundary > slipped[0]]
    assert slipped and directions == {late} and later, (
        f"{what}: the model's packet has slips {packet.slips} and changes {packet.changes}")
    dut._log.info(f"{what}: slipped windows at {slipped}, corrections land at {later}")
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    await run_and_check(dut, apb, Runner(dut, what), samples, expected, what)
    await check_assertions(dut)


@cocotb.test()
async def slip_late_then_nco_correction(dut):
    """A late slip in mid-packet, then an NCO correction at a later window: beats equal to the model's."""
    await slip_then_correction(dut, -SLIP_PPM, True, "late slip")


@cocotb.test()
async def slip_early_then_nco_correction(dut):
    """An early slip in mid-packet, then an NCO correction at a later window: beats equal to the model's."""
    await slip_then_correction(dut, SLIP_PPM, False, "early slip")


@cocotb.test()
async def slip_and_nco_correction_on_one_window(dut):
    """A slip and the tracker's NCO correction land on the same window, without gaps: beats equal to the model's."""
    what = "slip with correction"
    tables = model_tables()
    config, samples, expected = slip_packet(tables, SLIP_WITH_CORRECTION_PPM, "top/slip-correction")
    windows = expected.packets[0].windows
    both = [k for k in range(1, len(windows)) if windows[k].slip and windows[k].version != windows[k - 1].version]
    assert both, f"{what}: no window of the model's packet takes a slip and a new NCO version at once"
    dut._log.info(f"{what}: the model slips window {both[0]} and changes its NCO version")
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    await run_and_check(dut, apb, Runner(dut, what), samples, expected, what)
    await check_assertions(dut)


@cocotb.test()
async def reset_mid_packet(dut):
    """Reset alone and while a packet with input gaps streams out, then a clean packet."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=3)
    bounds = sections(config)
    gaps = [(bounds["ls2"], 40), (bounds["data"] + 100, 200)]
    await reset_alone_then_mid_packet(dut, tables, config, "top/reset-gaps", gaps, 608)
    await check_assertions(dut)
