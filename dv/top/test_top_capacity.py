"""Alignment buffer capacity at the worst accepted timing settings."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import top_packets as tp
from top_checks import (BUILD_MASK, check_results, check_strobes, configure, fail_on_beats, model_tables,
                        packets_entered, quiet)
from top_env import MAX_CYCLES, NUM_ANT, Runner, check_assertions, start, wait_stimulus_done

# Worst case of the alignment buffer's capacity check: CP 128, Nc 2, back-off 127, tolerance 0
CP_LONG = 1
NC = 2
BACKOFF = 127
TOL = 0
SEARCH_LEN = 638
BUFFER_PAIRS = 1024
FIRST_READ_DISTANCE = 985
EARLY_SLIPS = 76

# A sampling offset above one sample per six windows keeps the tracker slipping early at its highest rate,
# once every six windows from window 11, so a packet of 6 n + 6 data symbols takes exactly n early slips
CAPACITY_PPM = 300.0
SLIPS = int(os.environ.get("CK_CAPACITY_SLIPS", str(EARLY_SLIPS)))
CAPACITY_SYMBOLS = 6 * SLIPS + 6
OFFSET_HZ = 1.5e6
SNR_DB = 30.0
LEAD = 300
TAIL = 300
SEED = "top/capacity"
PROBE_SAMPLES = 6000
PATH_GAINS = np.round(np.arange(0.60, 1.001, 0.02), 2)
DRAIN_CYCLES = 6000


def log(dut, message):
    dut._log.info(f"capacity: {message}")


def worst_config(num_data, offset):
    return tp.settings(NUM_ANT, cp_long=CP_LONG, num_data=num_data, nc=NC, backoff=BACKOFF, tol=TOL, offset=offset,
                       length=SEARCH_LEN)


def received_packet(tables, num_data):
    """Complex samples of a packet through two equal taps one sample apart, with offsets and noise."""
    sent = tp.air.transmit(tables, num_data, cp=128, modulation="qpsk", seed=SEED, lead=LEAD, tail=TAIL)
    rng = tp.channel.named_rng(SEED, 1)
    phase = 2 * np.pi * rng.random()
    taps = np.array([1.0, np.exp(2j * np.pi * rng.random())]) / np.sqrt(2)

    # Delay the resampling so that the first path of LS1 falls on a whole sample
    ratio = 1 + CAPACITY_PPM * 1e-6
    delay = sent.ls1_body - np.floor(sent.ls1_body / ratio) * ratio
    rows = []
    for _ in range(NUM_ANT):
        faded = np.convolve(sent.samples, taps)[:len(sent.samples)]
        moved = tp.channel.resample(tp.channel.apply_carrier_offset(faded, OFFSET_HZ, phase), CAPACITY_PPM, delay)
        rows.append(tp.channel.add_noise(moved, SNR_DB, sent.rms, rng))
    return np.array(rows), sent.rms, phase


def strongest_path(tables, length, rms, phase, position, gain):
    """A lone path that carries only LS1 and LS2, placed so that its LS1 peak is at position.

    Its path metric beats each of the two real taps while the energy metric over two positions does not, so
    fine timing puts the strongest path at the end of the search and theta1 at its start.
    """
    path = np.zeros(length, complex)
    body = tables.long * rms * gain
    path[position:position + 512] = body
    path[position + 640:position + 1152] = -body
    n = np.arange(length)
    return path * np.exp(1j * (2 * np.pi * OFFSET_HZ / tp.air.SAMPLE_RATE * n + phase))


def quantized(rows):
    return tp.even(np.array([tp.channel.quantize(row) for row in rows]))


def decide(samples, tables, config):
    """The model's acquisition of the first packet from the start of a capture."""
    masked, metrics = tp.rx.prepare(samples[:, :PROBE_SAMPLES], tables, config)
    _, packet, _, cycle = tp.rx.acquire(masked, tables, config, metrics)
    assert packet is not None, "capacity: the model acquires no packet"
    return packet, cycle


def worst_capture(dut, tables):
    """Samples and settings with theta1 at the first search position and p1 at the last."""
    rows, rms, phase = received_packet(tables, CAPACITY_SYMBOLS)
    packet, _ = decide(quantized(rows), tables, worst_config(CAPACITY_SYMBOLS, -32))
    assert packet.decision.ok, f"capacity: the probe decision fails with reason {packet.decision.reason}"
    theta1 = packet.decision.theta1
    config = worst_config(CAPACITY_SYMBOLS, theta1 - packet.fall)
    log(dut, f"plateau fall at {packet.fall}, first path at {theta1}, search offset {config.timing.search_offset}")

    # Find the gains of the added path that give the worst case and take the middle one
    passing = []
    for gain in PATH_GAINS:
        samples = quantized(rows + strongest_path(tables, rows.shape[1], rms, phase, theta1 + SEARCH_LEN - 1, gain))
        packet, _ = decide(samples, tables, config)
        decision = packet.decision
        if decision.ok and decision.theta1 == theta1 and decision.p1 == theta1 + SEARCH_LEN - 1:
            passing.append(float(gain))
    assert passing, f"capacity: no gain in {list(PATH_GAINS)} puts the strongest path at the end of the search"
    gain = passing[len(passing) // 2]
    log(dut, f"added path gains {passing} reach the worst case, taking {gain}")
    return quantized(rows + strongest_path(tables, rows.shape[1], rms, phase, theta1 + SEARCH_LEN - 1, gain)), config


def read_distances(packet):
    """Pairs between the write side and each window's first pair when that pair is read, without input gaps."""
    written = [window.issue + 1 - tp.rx.INPUT_LATENCY - tp.rx.DEROTATE_LATENCY for window in packet.windows]
    return [pair - (window.start >> 1) for pair, window in zip(written, packet.windows)]


def check_plan(dut, expected, config):
    """Check that the model's packet is the worst case with the largest run of early slips that fits."""
    ok = [p for p in expected.packets if p.decision.ok]
    assert len(ok) == 1 and len(expected.packets) == 1, f"capacity: the model received {len(ok)} packets, needs 1"
    packet = ok[0]
    decision = packet.decision
    theta_s = packet.fall + config.timing.search_offset
    assert (decision.theta1, decision.p1) == (theta_s, theta_s + SEARCH_LEN - 1), (
        f"capacity: theta1 {decision.theta1} and p1 {decision.p1} are not the ends of the search from {theta_s}")
    assert len(packet.windows) == config.num_data + 2, f"capacity: the model issued {len(packet.windows)} windows"
    late = [target for _, is_late, target in packet.slips if is_late]
    early = [target for _, is_late, target in packet.slips if not is_late]
    assert not late and len(early) == SLIPS, (
        f"capacity: the model accepts early slips at {early} and late ones at {late}, the test needs {SLIPS} early ones")

    # Expect the derived distances: 985 pairs at the first LS1 read, then one sample more for each early slip
    distances = read_distances(packet)
    start = packet.windows[0].start
    derived = FIRST_READ_DISTANCE + (start >> 1) - ((start - SLIPS) >> 1)
    assert distances[0] == FIRST_READ_DISTANCE, (
        f"capacity: LS1 is first read {distances[0]} pairs behind the write side, derived {FIRST_READ_DISTANCE}")
    assert max(distances) == derived < BUFFER_PAIRS, (
        f"capacity: windows are read up to {max(distances)} pairs behind the write side, derived {derived}")
    assert SLIPS != EARLY_SLIPS or derived == BUFFER_PAIRS - 1, (
        f"capacity: {EARLY_SLIPS} early slips leave {BUFFER_PAIRS - 1 - derived} pairs of the buffer unused")
    log(dut, f"model: {SLIPS} early slips at windows {early[0]} to {early[-1]}, read distance "
             f"{distances[0]} pairs at LS1 and {max(distances)} at most, {len(expected.beats)} beats")


async def stream_in_runs(dut, runner, valid, pairs, expected_beats):
    """Play a stimulus longer than the harness memory as consecutive runs and collect every beat and event."""
    run_ids = []
    for first in range(0, len(valid), MAX_CYCLES):
        last = min(first + MAX_CYCLES, len(valid))
        run_ids.append(await runner.run((valid[first:last], pairs[first:last])))
        await wait_stimulus_done(dut, last - first + 16)
        log(dut, f"cycles {first} to {last - 1} played, {int(dut.beat_count.value)} beats in this run")

    # Wait for the remaining beats of the last run
    earlier = sum(len(runner.beats(run_id)) for run_id in run_ids[:-1])
    waited = 0
    while earlier + int(dut.beat_count.value) < expected_beats and waited < DRAIN_CYCLES:
        await ClockCycles(dut.clk, 64)
        waited += 64
    await quiet(dut, "capacity")
    beats = [beat for run_id in run_ids for beat in runner.beats(run_id)]
    events = [event for run_id in run_ids for event in runner.events(run_id)]
    return beats, events


@cocotb.test()
async def capacity_worst_case_early_slips(dut):
    """CP 128, Nc 2, back-off 127, tolerance 0, theta1 and p1 at the two ends of the search, and a run of early
    slips, at most the 76 that the alignment buffer absorbs: every beat, strobe and result register as the model."""
    assert NUM_ANT == 1, f"the capacity test runs on the one-antenna build, this one has {NUM_ANT}"
    tables = model_tables()
    samples, config = worst_capture(dut, tables)
    expected = tp.expected_single(samples, tables, config)
    check_plan(dut, expected, config)

    apb = await start(dut)
    await configure(dut, apb, tables, config)
    runner = Runner(dut, "capacity")
    valid, pairs = tp.stimulus(samples, BUILD_MASK)
    log(dut, f"{len(valid)} cycles of stimulus in {-(-len(valid) // MAX_CYCLES)} runs")
    beats, events = await stream_in_runs(dut, runner, valid, pairs, len(expected.beats))
    fail_on_beats(beats, expected.beats, "capacity")
    assert len(beats) == len(expected.beats), f"capacity: {len(beats)} beats, model {len(expected.beats)}"
    check_strobes(events, expected.detections,
                  expected.false_triggers + expected.sync_failures + packets_entered(expected, samples.shape[1]),
                  "capacity")
    await check_results(apb, expected, "capacity")
    log(dut, f"{len(beats)} beats, strobes and result registers match the model, with {SLIPS} early slips")
    await check_assertions(dut)
