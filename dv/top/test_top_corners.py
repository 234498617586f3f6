"""Acquisition corner cases through the whole receiver."""

import cocotb
import numpy as np

import top_packets as tp
from top_checks import configure, model_tables, run_and_check
from top_env import NUM_ANT, Runner, check_assertions, start

try:
    from ck_model import measure
except ImportError:
    measure = None

NUM_DATA = 4
MODULATION = "qpsk"
CP = 64
LATE_DELAY = 40
LATE_GAIN_DB = 10.0
LATE_SNR_DB = 20.0
BURST_START = 100
BURST_PERIODS = 4
BURST_SNR_DB = 20.0
LEAD = 1200
TAIL = 300


def reset_settings():
    """Register reset settings for one antenna."""
    return tp.reset_config(NUM_DATA)


def late_taps():
    """A weak first path and a path 10 dB stronger LATE_DELAY samples later, unit energy."""
    taps = np.zeros(LATE_DELAY + 1, complex)
    taps[0] = 1.0
    taps[LATE_DELAY] = 10 ** (LATE_GAIN_DB / 20) * np.exp(1j)
    return taps / np.sqrt(np.sum(np.abs(taps) ** 2))


def through(sent, signal, taps, snr_db, rng):
    """One antenna's quantized capture of a signal through taps, with noise below the packet level."""
    faded = np.convolve(signal, taps)[:len(signal)]
    noisy = tp.channel.add_noise(faded, snr_db, sent.rms, rng)
    return tp.even(tp.channel.quantize(noisy)[None, :])


async def stream(dut, samples, expected, tables, config, what):
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    runner = Runner(dut, what.replace(" ", "_"))
    await run_and_check(dut, apb, runner, samples, expected, what)
    await check_assertions(dut)


@cocotb.test()
async def strongest_path_late(dut):
    """A path 10 dB above the first one and 40 samples later still gives ISI-free windows."""
    assert NUM_ANT == 1, f"the corner packets run on the one-antenna build, this one has {NUM_ANT}"
    what = "strongest path late"
    tables = model_tables()
    config = reset_settings()
    dut._log.info(f"{what}: settings {measure.describe(config)}")

    # Pass one packet through the two-path channel
    sent = tp.air.transmit(tables, NUM_DATA, cp=CP, modulation=MODULATION, seed="top/corners/late",
                           lead=LEAD, tail=TAIL)
    taps = late_taps()
    strongest = int(np.argmax(np.abs(taps)))
    spread = len(taps) - 1
    assert strongest == LATE_DELAY and strongest > CP // 2, f"{what}: strongest path at {strongest}"
    samples = through(sent, sent.samples, taps, LATE_SNR_DB, np.random.default_rng(7))

    # Predict the beats
    expected = tp.expected_single(samples, tables, config)
    assert len(expected.packets) == 1, f"{what}: the model received {len(expected.packets)} packets, expected 1"
    packet = expected.packets[0]
    assert packet.decision.ok and len(packet.symbols) == NUM_DATA, (
        f"{what}: the model gave {len(packet.symbols)} of {NUM_DATA} symbols, timing reason {packet.decision.reason}")

    # Check every window start against the ISI-free part of its prefix
    bodies = [sent.ls1_body, sent.ls2_body] + [sent.data_body(k) for k in range(NUM_DATA)]
    assert len(packet.windows) == len(bodies), f"{what}: {len(packet.windows)} windows, expected {len(bodies)}"
    for window, body in zip(packet.windows, bodies):
        low = body - CP + spread
        assert low <= window.start <= body, (
            f"{what}: {window.kind} window starts at {window.start}, ISI-free part is {low} to {body}")
    dut._log.info(f"{what}: model window starts {[w.start - b for w, b in zip(packet.windows, bodies)]} "
                  f"from the first path of each body, ISI-free from {spread - CP}")

    # Stream it and compare beats, strobes and results
    await stream(dut, samples, expected, tables, config, what)


@cocotb.test()
async def false_trigger_on_noise_then_packet(dut):
    """A periodic noise burst triggers and fails in the accumulation, and the packet after it is received."""
    assert NUM_ANT == 1, f"the corner packets run on the one-antenna build, this one has {NUM_ANT}"
    what = "false trigger then packet"
    tables = model_tables()
    config = reset_settings()
    rng = np.random.default_rng(11)

    # Add a burst of noise repeating every 64 samples in the silent lead
    sent = tp.air.transmit(tables, NUM_DATA, cp=CP, modulation=MODULATION, seed="top/corners/burst",
                           lead=LEAD, tail=TAIL)
    period = sent.rms * (rng.standard_normal(64) + 1j * rng.standard_normal(64)) / np.sqrt(2)
    signal = sent.samples.copy()
    signal[BURST_START:BURST_START + 64 * BURST_PERIODS] += np.tile(period, BURST_PERIODS)
    samples = through(sent, signal, np.ones(1), BURST_SNR_DB, rng)

    # Predict one false trigger before the packet
    expected = tp.expected_single(samples, tables, config)
    kinds = [kind for kind, _ in expected.events]
    dut._log.info(f"{what}: model events {expected.events}")
    assert expected.false_triggers == 1 and expected.detections == 2, (
        f"{what}: model gave {expected.false_triggers} false triggers of {expected.detections} triggers, expected 1 of 2")
    assert kinds.index("false_trig") < kinds.index("acq_valid"), f"{what}: the false trigger is not the first one"
    # Expect the plateau to break within the accumulation, at the end of the burst
    trigger = dict(expected.events)["agc_freeze"]
    false_sample = dict(expected.events)["false_trig"]
    assert false_sample < trigger + config.detect.acc_len, (
        f"{what}: false trigger at sample {false_sample}, not within the accumulation from {trigger}")
    assert false_sample < BURST_START + 64 * BURST_PERIODS + 64, (
        f"{what}: false trigger at sample {false_sample}, after the burst")
    assert len(expected.packets) == 1 and expected.packets[0].decision.ok, f"{what}: the model lost the packet"
    assert len(expected.packets[0].symbols) == NUM_DATA, f"{what}: the model gave a short packet"

    # Stream it and compare beats, the freeze and release order and the counters
    await stream(dut, samples, expected, tables, config, what)
