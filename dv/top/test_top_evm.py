"""EVM packets through the whole receiver."""

import cocotb
import numpy as np

import top_packets as tp
from top_checks import configure, model_tables, run_and_check, run_with_commit_after_trigger
from top_env import NUM_ANT, Runner, check_assertions, start

try:
    from ck_model import chest, float_rx, measure
except ImportError:
    chest = float_rx = measure = None

SNR_DB = 30.0
NUM_DATA = 16
MODULATION = "64qam"
LEAD = 700
TAIL = 300
THRESHOLD_FULL = (1 << 16) - 1


def reset_settings(antennas):
    """Register reset settings, as the EVM measurement uses, with every antenna of the build enabled."""
    config = tp.reset_config(NUM_DATA)
    config.ant_mask = (1 << antennas) - 1
    return config


def evm_gap(values, ideal, sent, out_scale):
    """Fixed and float EVM of one packet in dB and their difference."""
    fixed = np.asarray(values) / (out_scale * 128 * np.sqrt(2))
    fixed_db = 10 * np.log10(np.sum(np.abs(fixed - sent) ** 2) / np.sum(np.abs(sent) ** 2))
    float_db = 10 * np.log10(np.sum(np.abs(ideal - sent) ** 2) / np.sum(np.abs(sent) ** 2))
    return fixed_db, float_db, fixed_db - float_db


def beat_values(beats, num_data):
    """Complex data subcarriers of each symbol from recorded beats, in the model's bin order."""
    lanes = [lane for beat in beats for lane in beat.lanes]
    values = np.array([i + 1j * q for i, q, _ in lanes])
    return values.reshape(num_data, -1)


async def evm_packet(dut, profile, antennas=1):
    """One 30 dB packet of the profile, bit for bit against the model, with its EVM gap logged."""
    assert NUM_ANT == antennas, f"this EVM packet runs on the {antennas}-antenna build, this one has {NUM_ANT}"
    tables = model_tables()
    config = reset_settings(antennas)
    dut._log.info(f"{profile}: settings {measure.describe(config)}")

    # Pass one packet through the profile's channel
    seed = f"top/evm/{profile}"
    sent = tp.air.transmit(tables, NUM_DATA, modulation=MODULATION, seed=seed, lead=LEAD, tail=TAIL)
    capture = tp.channel.receive(sent, num_ant=antennas, profile=profile, snr_db=SNR_DB, seed=seed)
    samples = tp.even(capture.samples)

    # Predict the beats and the model's EVM gap
    expected = tp.expected_single(samples, tables, config)
    assert len(expected.packets) == 1, f"{profile}: the model received {len(expected.packets)} packets, expected 1"
    packet = expected.packets[0]
    assert packet.decision.ok and len(packet.symbols) == NUM_DATA, (
        f"{profile}: the model gave {len(packet.symbols)} of {NUM_DATA} symbols, timing reason {packet.decision.reason}")
    landed = [track.cycle for track in packet.tracks if track.correction is not None]
    assert landed, f"{profile}: no NCO correction landed within the packet's {NUM_DATA} symbols"
    ideal = float_rx.float_receive(capture, sent, tables)
    model_values = np.array([symbol.values for symbol in packet.symbols])
    fixed_db, float_db, gap = evm_gap(model_values, ideal, sent.data, config.eq.out_scale)
    dut._log.info(f"{profile}: model EVM fixed {fixed_db:.2f} dB, float {float_db:.2f} dB, gap {gap:.2f} dB, "
                  f"{len(landed)} NCO corrections, smoothing set {packet.estimate.smooth_set}")

    # Stream it and compare beats, strobes and results
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    runner = Runner(dut, profile)
    run_id = await run_and_check(dut, apb, runner, samples, expected, f"{profile} EVM packet")

    # Log the EVM gap of the design's own beats
    seen = beat_values(runner.beats(run_id), NUM_DATA)
    fixed_db, float_db, gap = evm_gap(seen, ideal, sent.data, config.eq.out_scale)
    dut._log.info(f"evm packet ({profile}): fixed {fixed_db:.2f} dB, float {float_db:.2f} dB, gap {gap:.2f} dB "
                  f"(one packet, logged only)")
    await check_assertions(dut)


@cocotb.test()
async def evm_awgn(dut):
    """A 30 dB 64-QAM packet on AWGN matches the model bit for bit."""
    await evm_packet(dut, "awgn")


@cocotb.test()
async def evm_short(dut):
    """A 30 dB 64-QAM packet on the short indoor profile matches the model bit for bit."""
    await evm_packet(dut, "short")


@cocotb.test()
async def evm_indoor(dut):
    """A 30 dB 64-QAM packet on the two-cluster indoor profile matches the model bit for bit."""
    await evm_packet(dut, "indoor")


@cocotb.test()
async def evm_dense(dut):
    """A 30 dB 64-QAM packet on the dense 48-sample profile matches the model bit for bit."""
    await evm_packet(dut, "dense")


@cocotb.test()
async def evm_dense_antennas(dut):
    """A 30 dB 64-QAM packet on the dense profile through four antennas matches the model bit for bit."""
    await evm_packet(dut, "dense", antennas=4)


def first_counting_threshold(estimate):
    """Smallest threshold under which the packet's coherence counts, so one less leaves it uncounted."""
    sums = estimate.spread_sum
    low, high = 0, THRESHOLD_FULL
    assert chest.choose_set(*sums, (high,)) == 1, "the coherence counts under no threshold"
    while low < high:
        middle = (low + high) // 2
        if chest.choose_set(*sums, (middle,)):
            high = middle
        else:
            low = middle + 1
    return low


def other_windows(seed):
    """Three sets of windows unlike the reset ones, each summing to 1024 with every tap in use."""
    rng = np.random.default_rng(seed)
    taps = rng.integers(-120, 160, size=np.asarray(chest.reset_taps()).shape)
    for s in range(taps.shape[0]):
        for h in range(taps.shape[1]):
            taps[s, h, 0] = 0
            taps[s, h, 0] = chest.TAP_ONE - 2 * taps[s, h, 1:h + 1].sum() - taps[s, h, h + 1:].sum()
    return taps


@cocotb.test()
async def evm_smoothing_back_to_back(dut):
    """Back-to-back packets whose coherence sits one threshold step either side, with their own windows."""
    tables = model_tables()
    first = tp.settings(NUM_ANT, num_data=3)
    second = tp.settings(NUM_ANT, num_data=3)
    second.chest.smooth_taps = other_windows(31)
    a = tp.packet_capture(tables, NUM_ANT, first, "top/evm/b2b", packet=1, snr_db=SNR_DB, profile="short")
    b = tp.packet_capture(tables, NUM_ANT, second, "top/evm/b2b", packet=2, snr_db=SNR_DB, profile="short",
                          lead=0, tail=TAIL)
    samples = tp.even(np.concatenate([a, b], axis=1))

    # Place the first packet's t1 on its coherence and the second's one step above it
    probe = tp.expected_sequence(samples, tables, [first, second])
    assert len(probe.packets) == 2 and all(p.estimate is not None for p in probe.packets), (
        "the model did not estimate both test packets")
    first.chest.smooth_thr = (first_counting_threshold(probe.packets[0].estimate), 0)
    second.chest.smooth_thr = (first_counting_threshold(probe.packets[1].estimate) - 1, 0)
    expected = tp.expected_sequence(samples, tables, [first, second])
    sets = [p.estimate.smooth_set for p in expected.packets]
    assert sets == [1, 0], f"the model chose sets {sets} at the boundary thresholds, expected [1, 0]"
    dut._log.info(f"smoothing back to back: thresholds {first.chest.smooth_thr} and {second.chest.smooth_thr}, "
                  f"sets {sets}, the second packet with its own windows")

    await run_with_commit_after_trigger(dut, tables, samples, expected, first, second, 43,
                                        "smoothing back to back", [0, 3 * 192], [3 * 192 - 1, 6 * 192 - 1])
    await check_assertions(dut)
