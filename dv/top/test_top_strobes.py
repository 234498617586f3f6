"""Gain strobes and detections at short detector settings."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge
from cocotb.utils import get_sim_time

import top_packets as tp
from top_checks import BUILD_MASK, DRAIN_MARGIN, collect_beats, configure, model_tables
from top_env import NUM_ANT, REGS, Runner, check_assertions, start, wait_stimulus_done

try:
    from ck_model import air
    from ck_model.seeds import named_rng
except ImportError:
    air = named_rng = None

# Noise 10 dB below the nominal packet level, as a per-component RMS
NOISE_SNR_DB = 10.0
NOISE_RMS = 512 / np.sqrt(2) / 10 ** (NOISE_SNR_DB / 20)

# Detector settings of the abandoned-trigger cases: PLATEAU_FRAC 4, CONFIRM_FRAC 20
LOW_PLATEAU_FRAC = 4
NOISE_SAMPLES = 6000

# Noise summed over four antennas triggers less often, so each build has its own seed
NOISE_SEEDS = {"hold2": {1: "top/strobes/hold2", 4: "top/strobes/hold2/4/3"},
               "hold1": {1: "top/strobes/hold1", 4: "top/strobes/hold1/4/0"}}

# Packets of one data symbol behind 1,500-sample gaps
PACKETS = int(os.environ.get("CK_STROBE_PACKETS", "30"))
PACKET_GAP = 1500
PACKET_SNR_DB = (6.0, 10.0)
PACKET_ACC_LEN = 64
PACKET_SEEDS = {1: "top/strobes/packets/1/7", 4: "top/strobes/packets/4/4"}

# Short settings: noise at the low plateau threshold, then one packet
SHORT_VALUES = range(4)
SHORT_LEAD = 3000
SHORT_SEEDS = int(os.environ.get("CK_STROBE_SHORT_SEEDS", "1"))

# Cycles after the last pair for its detector events to reach the ports
EVENT_MARGIN = 64

# Zero samples that end every capture. The model makes no decision for an acquisition whose fine timing
# reads past the end of its capture, and cannot place the derotator's origin of one that starts in the
# last pairs, so every capture ends in a silence that holds the last decision's samples and in which the
# detector never triggers.
QUIET_TAIL = 2048


def require_model():
    tp.require_model()
    assert named_rng is not None, "cannot draw the stimulus: ck_model.seeds is not importable"


def detector_config(hold, acc_len=None, plateau_frac=None):
    """Register reset settings for one data symbol, with the detector fields given."""
    config = tp.reset_config(1)
    config.ant_mask = BUILD_MASK
    config.detect.plateau_hold = hold
    if acc_len is not None:
        config.detect.acc_len = acc_len
    if plateau_frac is not None:
        config.detect.plateau_frac = plateau_frac
    return config


def describe(config):
    d = config.detect
    return (f"PLATEAU_FRAC {d.plateau_frac}, PLATEAU_HOLD {d.plateau_hold}, CONFIRM_FRAC {d.confirm_frac}, "
            f"ACC_LEN {d.acc_len}, FALL_TIMEOUT {d.fall_timeout}")


def quiet(samples):
    return np.concatenate([tp.even(samples), np.zeros((samples.shape[0], QUIET_TAIL), complex)], axis=1)


def noise(count, seed):
    """Quantized white noise on every antenna."""
    rng = named_rng(seed)
    parts = rng.standard_normal((2, NUM_ANT, count)) * NOISE_RMS
    return quiet(np.array([tp.channel.quantize(row) for row in parts[0] + 1j * parts[1]]))


def packet(tables, seed, index, lead, snr_db, tail=0, profile="awgn"):
    """One packet of one QPSK data symbol behind lead samples of channel noise."""
    sent = air.transmit(tables, 1, cp=64, modulation="qpsk", seed=f"{seed}/payload", packet=index, lead=lead,
                        tail=tail)
    rng = named_rng(f"{seed}/offset", index)
    return tp.channel.receive(sent, num_ant=NUM_ANT, profile=profile, snr_db=snr_db,
                              offset_hz=float(rng.uniform(-2e6, 2e6)), seed=f"{seed}/channel", index=index).samples


def packet_train(tables, seed, count):
    """Packets at 6 or 10 dB on the indoor profile, each behind a gap of channel noise."""
    rng = named_rng(f"{seed}/snr")
    rows = [packet(tables, seed, n, PACKET_GAP, float(rng.choice(PACKET_SNR_DB)), tail=300 if n == count - 1 else 0,
                   profile="indoor")
            for n in range(count)]
    return quiet(np.concatenate(rows, axis=1))


def expect(samples, tables, config, what):
    """The model's receiver result, with its sequencer trace checked."""
    result = tp.rx.receive(samples, tables, config)
    gain = result.gain
    assert gain is not None and gain.error is None, f"{what}: model sequencer refused its detector: {gain.error}"
    assert gain.detections == sum(1 for kind, _ in result.events if kind == "agc_freeze"), (
        f"{what}: model counts {gain.detections} detections of its triggers")
    return result


def pair_summary(gain):
    return ", ".join(f"{kind} {len(cycles)}" for kind, cycles in gain.pairs.items())


def high_cycles(events, name, origin):
    """Model cycles in which a strobe was high, from the recorded level changes."""
    cycles = []
    rise = None
    for cycle, kind, value in events:
        if kind != name:
            continue
        if value == 1:
            rise = cycle
        elif rise is not None:
            cycles.extend(range(rise - origin, cycle - origin))
            rise = None
    if rise is not None:
        cycles.append(rise - origin)
    return cycles


def order_problems(freezes, releases):
    """Strobes in one cycle, or two of a kind without the other between."""
    problems = []
    both = sorted(set(freezes) & set(releases))
    if both:
        problems.append(f"agc_freeze and agc_release together in cycle {both[0]} ({len(both)} cycles)")
    merged = sorted([(c, "agc_freeze") for c in freezes] + [(c, "agc_release") for c in releases])
    for (c0, n0), (c1, n1) in zip(merged, merged[1:]):
        if n0 == n1:
            problems.append(f"{n0} in cycles {c0} and {c1} without the other strobe between")
            break
    if merged and merged[0][1] != "agc_freeze":
        problems.append(f"first strobe is agc_release in cycle {merged[0][0]}")
    return problems


def strobe_problems(events, origin, gain):
    """Compare every strobe cycle with the model's trace."""
    seen = {name: high_cycles(events, name, origin) for name in ("agc_freeze", "agc_release")}
    problems = order_problems(seen["agc_freeze"], seen["agc_release"])
    for name, want in (("agc_freeze", gain.freezes), ("agc_release", gain.releases)):
        got = seen[name]
        if got == want:
            continue
        n = next((k for k, (a, b) in enumerate(zip(got, want)) if a != b), min(len(got), len(want)))
        problems.append(f"{name} in {len(got)} cycles, model {len(want)}, first difference at strobe {n}: "
                        f"seen {got[n:n + 3]}, model {want[n:n + 3]}")
    return problems


async def counter_problems(apb, result, config, gain):
    decided = sum(1 for p in result.packets if p.decision.ok and len(p.windows) == config.num_data + 2)
    want = {REGS.CNT_DETECT: ("detections", gain.detections),
            REGS.CNT_FALSE_TRIG: ("false triggers", gain.false_triggers),
            REGS.CNT_SYNC_FAIL: ("sync failures", gain.sync_failures),
            REGS.CNT_PACKET: ("packets", decided)}
    problems = []
    for n, (name, value) in want.items():
        seen = await apb.read_ok(REGS.REG_CNT(n))
        if seen != value:
            problems.append(f"{name} counter reads {seen}, model {value}")
    return problems


async def run_case(dut, tables, samples, config, what, result=None):
    """Stream a capture from reset and compare beats, every strobe cycle and the counters with the model."""
    result = result or expect(samples, tables, config, what)
    gain = result.gain
    dut._log.info(f"{what}: {describe(config)}; model: {gain.detections} detections, {gain.false_triggers} false "
                  f"triggers, {gain.sync_failures} sync failures, {len(gain.freezes)} freezes, "
                  f"{len(gain.releases)} releases, pairs: {pair_summary(gain)}, {len(result.beats)} beats")

    # Start from reset, leaving the read-only phase of the last check first
    if get_sim_time(unit="ps") > 0:
        await FallingEdge(dut.clk)
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    runner = Runner(dut, what.replace(" ", "_"))
    valid, pairs = tp.stimulus(samples, BUILD_MASK)
    run_id = await runner.run((valid, pairs))
    origin = runner.start_cycle(run_id) + 1
    await wait_stimulus_done(dut, len(valid) + 16)
    await ClockCycles(dut.clk, EVENT_MARGIN)

    # Collect every difference, so that a failure names beats, strobes and counters at once
    problems = []
    try:
        await collect_beats(dut, runner, run_id, result.beats, DRAIN_MARGIN, what)
    except AssertionError as error:
        problems.append(str(error).splitlines()[0])
    problems += strobe_problems(runner.events(run_id), origin, gain)
    problems += await counter_problems(apb, result, config, gain)
    await check_assertions(dut)
    assert not problems, f"{what}: " + "; ".join(problems)
    dut._log.info(f"{what}: {len(result.beats)} beats, {len(gain.freezes) + len(gain.releases)} strobes and "
                  f"the counters match the model")


def consecutive(first, second):
    return [c for c in first if c + 1 in second]


@cocotb.test()
async def hold2_abandon_then_trigger(dut):
    """PLATEAU_HOLD 2 on noise: a trigger abandoned within its pair, then a new trigger in the next pair."""
    require_model()
    what = "hold 2 abandon then trigger"
    tables = model_tables()
    config = detector_config(2, plateau_frac=LOW_PLATEAU_FRAC)
    samples = noise(NOISE_SAMPLES, NOISE_SEEDS["hold2"][NUM_ANT])
    result = expect(samples, tables, config, what)
    cases = consecutive(result.gain.pairs["abandoned"], result.gain.pairs["owed"])
    assert cases, f"{what}: the model has no abandoned trigger followed by a trigger in the next pair"
    dut._log.info(f"{what}: model abandons a trigger and triggers again in the next pair in cycles {cases}")
    await run_case(dut, tables, samples, config, what, result)


@cocotb.test()
async def hold1_false_then_trigger(dut):
    """PLATEAU_HOLD 1 on noise: a false trigger and a new trigger in one pair of an acquisition."""
    require_model()
    what = "hold 1 false then trigger"
    tables = model_tables()
    config = detector_config(1, plateau_frac=LOW_PLATEAU_FRAC)
    samples = noise(NOISE_SAMPLES, NOISE_SEEDS["hold1"][NUM_ANT])
    result = expect(samples, tables, config, what)
    gain = result.gain
    cases = gain.pairs["false_then_trigger"]
    assert cases, f"{what}: the model has no false trigger followed by a trigger in one pair"
    following = [c for c in cases if c - 1 in gain.freezes]
    assert following, f"{what}: no false-then-trigger pair comes in the cycle after its freeze"
    dut._log.info(f"{what}: model has false-then-trigger pairs in cycles {cases[:8]}, "
                  f"{len(following)} of them one cycle after the freeze")
    await run_case(dut, tables, samples, config, what, result)


@cocotb.test()
async def hold1_packets_keep_detecting(dut):
    """PLATEAU_HOLD 1, ACC_LEN 64: one-symbol packets at 6 or 10 dB behind 1,500-sample gaps are all received."""
    require_model()
    what = "hold 1 packets keep detecting"
    tables = model_tables()
    config = detector_config(1, acc_len=PACKET_ACC_LEN)
    seed = PACKET_SEEDS[NUM_ANT]
    samples = packet_train(tables, seed, PACKETS)
    result = expect(samples, tables, config, what)
    gain = result.gain
    received = sum(1 for p in result.packets if p.decision.ok)
    dut._log.info(f"{what}: seed {seed}, {PACKETS} packets, {samples.shape[1] // 2} cycles, model receives "
                  f"{received}, false-then-trigger pairs in cycles {gain.pairs['false_then_trigger']}")
    assert gain.pairs["false_then_trigger"], f"{what}: seed {seed} gives no false-then-trigger pair in the model"
    assert received == PACKETS, f"{what}: the model receives {received} of {PACKETS} packets"
    await run_case(dut, tables, samples, config, what, result)


@cocotb.test()
async def strobes_every_short_setting(dut):
    """Every PLATEAU_HOLD and ACC_LEN from 0 to 3 on noise at a low plateau threshold, then one packet."""
    require_model()
    tables = model_tables()
    seen = {kind: 0 for kind in ("abandoned", "owed", "false_then_trigger")}
    failures = []
    for hold in SHORT_VALUES:
        for acc_len in SHORT_VALUES:
            for index in range(SHORT_SEEDS):
                what = f"hold {hold} acc_len {acc_len} seed {index}"
                config = detector_config(hold, acc_len=acc_len, plateau_frac=LOW_PLATEAU_FRAC)
                seed = f"top/strobes/short/{hold}/{acc_len}/{index}"
                samples = quiet(packet(tables, seed, 0, SHORT_LEAD, NOISE_SNR_DB, tail=300))
                try:
                    result = expect(samples, tables, config, what)
                    for kind, cycles in result.gain.pairs.items():
                        seen[kind] += len(cycles)
                    await run_case(dut, tables, samples, config, what, result)
                except AssertionError as error:
                    failures.append(str(error))
                    dut._log.error(f"{what}: FAILED: {error}")
    dut._log.info(f"short settings: {len(SHORT_VALUES) ** 2 * SHORT_SEEDS} runs, {len(failures)} failed, "
                  f"model pairs over all runs: {seen}")
    assert all(seen.values()), f"short settings: some kinds of pair never occurred in the model: {seen}"
    assert not failures, f"{len(failures)} short-setting runs failed: " + " | ".join(failures)
