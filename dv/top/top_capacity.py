"""Worst-case alignment buffer captures and long streams."""

from dataclasses import dataclass

import numpy as np
from cocotb.triggers import ClockCycles

import top_packets as tp
from top_checks import quiet
from top_env import HARNESS_CYCLES, NUM_ANT, wait_stimulus_done

READ_LIMIT = 1022
OFFSET_HZ = 1.5e6
SNR_DB = 30.0
LEAD = 300
TAIL = 300
PROBE_SAMPLES = 6000
PATH_GAINS = np.round(np.arange(0.60, 1.001, 0.02), 2)
DRAIN_CYCLES = 6000

# A sampling offset above one sample per six windows keeps the tracker slipping early at its highest rate,
# once every six windows from window 11, so a packet of 6 n + 6 data symbols takes exactly n early slips
SLIP_PPM = 300.0
FIRST_SLIP_WINDOW = 11
SLIP_WINDOWS = 6


@dataclass
class WorstCase:
    """Timing settings that put theta1 at the first search position and p1 at the last."""
    cp_long: int
    nc: int
    backoff: int
    tol: int
    search_len: int

    @property
    def cp(self):
        return 128 if self.cp_long else 64

    def config(self, num_data, offset):
        return tp.settings(NUM_ANT, cp_long=self.cp_long, num_data=num_data, nc=self.nc, backoff=self.backoff,
                           tol=self.tol, offset=offset, length=self.search_len)


def symbols_for(slips):
    """Data symbols of a packet that takes exactly this many early slips at the highest rate."""
    return SLIP_WINDOWS * slips + SLIP_WINDOWS


def slip_window(n):
    """Window that the n-th early slip (from 1) moves first."""
    return FIRST_SLIP_WINDOW + SLIP_WINDOWS * (n - 1) + SLIP_WINDOWS


def received_packet(tables, num_data, cp, seed, ppm=SLIP_PPM):
    """Complex samples of a packet through two equal taps one sample apart, with offsets and noise."""
    sent = tp.air.transmit(tables, num_data, cp=cp, modulation="qpsk", seed=seed, lead=LEAD, tail=TAIL)
    rng = tp.channel.named_rng(seed, 1)
    phase = 2 * np.pi * rng.random()
    taps = np.array([1.0, np.exp(2j * np.pi * rng.random())]) / np.sqrt(2)

    # Delay the resampling so that the first path of LS1 falls on a whole sample
    ratio = 1 + ppm * 1e-6
    delay = sent.ls1_body - np.floor(sent.ls1_body / ratio) * ratio
    rows = []
    for _ in range(NUM_ANT):
        faded = np.convolve(sent.samples, taps)[:len(sent.samples)]
        moved = tp.channel.resample(tp.channel.apply_carrier_offset(faded, OFFSET_HZ, phase), ppm, delay)
        rows.append(tp.channel.add_noise(moved, SNR_DB, sent.rms, rng))
    return np.array(rows), sent.rms, phase


def strongest_path(tables, length, rms, phase, position, gain, period):
    """A lone path that carries only LS1 and LS2, placed so that its LS1 peak is at position.

    Its path metric beats each of the two real taps while the energy metric over two positions does not, so
    fine timing puts the strongest path at the end of the search and theta1 at its start.
    """
    path = np.zeros(length, complex)
    body = tables.long * rms * gain
    path[position:position + 512] = body
    path[position + period:position + period + 512] = -body
    n = np.arange(length)
    return path * np.exp(1j * (2 * np.pi * OFFSET_HZ / tp.air.SAMPLE_RATE * n + phase))


def quantized(rows):
    return tp.even(np.array([tp.channel.quantize(row) for row in rows]))


def decide(samples, tables, config):
    """The model's acquisition of the first packet from the start of a capture."""
    masked, metrics = tp.rx.prepare(samples[:, :PROBE_SAMPLES], tables, config)
    _, packet, _, cycle = tp.rx.acquire(masked, tables, config, metrics)
    assert packet is not None, "worst case: the model acquires no packet"
    return packet, cycle


def worst_capture(log, tables, case, num_data, seed):
    """Samples and settings of one packet with theta1 at the first search position and p1 at the last."""
    rows, rms, phase = received_packet(tables, num_data, case.cp, seed)
    packet, _ = decide(quantized(rows), tables, case.config(num_data, -32))
    assert packet.decision.ok, f"worst case: the probe decision fails with reason {packet.decision.reason}"
    theta1 = packet.decision.theta1
    config = case.config(num_data, theta1 - packet.fall)
    last = theta1 + case.search_len - 1
    period = config.period
    log(f"plateau fall at {packet.fall}, first path at {theta1}, search offset {config.timing.search_offset}")

    # Find the gains of the added path that give the worst case and take the middle one
    passing = []
    for gain in PATH_GAINS:
        samples = quantized(rows + strongest_path(tables, rows.shape[1], rms, phase, last, gain, period))
        packet, _ = decide(samples, tables, config)
        decision = packet.decision
        if decision.ok and decision.theta1 == theta1 and decision.p1 == last:
            passing.append(float(gain))
    assert passing, f"worst case: no gain in {list(PATH_GAINS)} puts the strongest path at the end of the search"
    gain = passing[len(passing) // 2]
    log(f"added path gains {passing} reach the worst case, taking {gain}")
    return quantized(rows + strongest_path(tables, rows.shape[1], rms, phase, last, gain, period)), config


def read_distances(packet):
    """Pairs between the write side and each window's first pair when that pair is read, without input gaps."""
    written = [window.issue + 1 - tp.rx.INPUT_LATENCY - tp.rx.DEROTATE_LATENCY for window in packet.windows]
    return [pair - (window.start >> 1) for pair, window in zip(written, packet.windows)]


async def stream_in_runs(dut, runner, valid, pairs, expected_beats, what):
    """Play a long stimulus in as few runs as the harness memory allows and collect every beat and event."""
    run_ids = []
    for first in range(0, len(valid), HARNESS_CYCLES):
        last = min(first + HARNESS_CYCLES, len(valid))
        run_ids.append(await runner.run((valid[first:last], pairs[first:last])))
        await wait_stimulus_done(dut, last - first + 16)
        dut._log.info(f"{what}: cycles {first} to {last - 1} played, {int(dut.beat_count.value)} beats in this run")

    # Wait for the remaining beats of the last run
    earlier = sum(len(runner.beats(run_id)) for run_id in run_ids[:-1])
    waited = 0
    while earlier + int(dut.beat_count.value) < expected_beats and waited < DRAIN_CYCLES:
        await ClockCycles(dut.clk, 64)
        waited += 64
    await quiet(dut, what)
    beats = [beat for run_id in run_ids for beat in runner.beats(run_id)]
    events = [event for run_id in run_ids for event in runner.events(run_id)]
    return beats, events
