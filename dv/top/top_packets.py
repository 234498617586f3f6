"""Packet stimulus, receiver settings and expected values from the reference model."""

from dataclasses import dataclass, field

import numpy as np

from top_env import REGS, pairs_from_samples, spread_with_gaps

try:
    from ck_model import air, channel, rx
    MODEL_ERROR = None
except ImportError as error:
    air = channel = rx = None
    MODEL_ERROR = f"reference model not importable ({error})"

SIDX_MOD = 1 << 16


def require_model():
    """Fail with a clear reason when the model's receiver cannot give expected values."""
    if MODEL_ERROR is not None:
        raise AssertionError(f"cannot compute expected values: {MODEL_ERROR}")
    for name in ("receive", "receive_packets", "RxConfig"):
        if not hasattr(rx, name):
            raise AssertionError(f"cannot compute expected values: ck_model.rx has no {name}")


def settings(num_ant, cp_long=0, num_data=4, nc=48, backoff=8, tol=16, offset=-32, length=None):
    """Receiver settings used by the packet tests, valid under the commit check."""
    config = rx.RxConfig(cp_long=cp_long, num_data=num_data)
    config.ant_mask = (1 << num_ant) - 1
    config.timing.nc = nc
    config.timing.backoff = backoff
    config.timing.tol = tol
    config.timing.search_offset = offset
    config.timing.search_len = length if length is not None else config.period - nc - 2 * tol

    # Keep most weights below saturation so that the weight bits are compared
    config.eq.weight_scale = 1
    return config


def packet_capture(tables, num_ant, config, seed, packet=0, lead=300, tail=0, snr_db=25.0, offset_hz=1.5e6,
                   profile="indoor", modulation="16qam"):
    """One packet through the model's channel: multipath, carrier offset and noise."""
    cp = 128 if config.cp_long else 64
    sent = air.transmit(tables, config.num_data, cp=cp, modulation=modulation, seed=seed, packet=packet,
                        lead=lead, tail=tail)
    captured = channel.receive(sent, num_ant=num_ant, profile=profile, snr_db=snr_db, offset_hz=offset_hz,
                               seed=seed, index=packet)
    return captured.samples


def silence(num_ant, count, seed, rms=4.0):
    """Low-level noise between packets, quantized like the converter."""
    rng = np.random.default_rng(seed)
    noise = rms * (rng.standard_normal((num_ant, count)) + 1j * rng.standard_normal((num_ant, count)))
    return np.array([channel.quantize(row) for row in noise])


def even(samples):
    if samples.shape[1] % 2:
        samples = np.concatenate([samples, np.zeros((samples.shape[0], 1), samples.dtype)], axis=1)
    return samples


@dataclass
class Expected:
    """What the model says the receiver delivers for one capture."""
    beats: list
    packets: list
    events: list
    configs: list = field(default_factory=list)

    @property
    def detections(self):
        return sum(1 for kind, _ in self.events if kind == "agc_freeze")

    @property
    def false_triggers(self):
        return sum(1 for kind, _ in self.events if kind == "false_trig")

    @property
    def sync_failures(self):
        return sum(1 for kind, _ in self.events if kind == "sync_fail")

    @property
    def packets_done(self):
        return sum(1 for kind, _ in self.events if kind == "pkt_end")


def expected_single(samples, tables, config):
    require_model()
    result = rx.receive(samples, tables, config)
    return Expected(beats=result.beats, packets=result.packets, events=result.events, configs=[config])


def expected_sequence(samples, tables, configs):
    """Receive packets with their own committed settings, one config per detected packet."""
    require_model()
    result = rx.receive_packets(samples, tables, configs)
    return Expected(beats=result.beats, packets=result.packets, events=result.events, configs=result.configs)


def result_registers(packet, config):
    """Result registers after a packet, from the model's packet record."""
    decision = packet.decision
    late = sum(1 for _, is_late, _ in packet.slips if is_late)
    early = len(packet.slips) - late
    return {
        REGS.REG_RES_COARSE: int(packet.angle) & 0xFFFF,
        REGS.REG_RES_RESIDUAL: int(packet.estimate.delta) & 0xFFFFFFFF,
        REGS.REG_RES_THETA1: int(decision.theta1) % SIDX_MOD,
        REGS.REG_RES_THETA2: int(decision.theta2) % SIDX_MOD,
        REGS.REG_RES_ESTIMATE: int(decision.estimate) % SIDX_MOD,
        REGS.REG_RES_EXP: int(packet.exponent),
        REGS.REG_RES_SLIPS: min(late, 255) << REGS.RES_SLIPS_LATE_SHIFT | min(early, 255) << REGS.RES_SLIPS_EARLY_SHIFT,
        REGS.REG_RES_FAIL: int(decision.reason),
    }


def stimulus(samples, mask, gap_pattern=None):
    """Per-cycle valid masks and pairs of a capture, with optional input gaps."""
    parts = pairs_from_samples(even(samples))
    if gap_pattern is None:
        return np.full(len(parts), mask), parts
    return spread_with_gaps(parts, gap_pattern, mask)


def gap_pattern(cycles, rng, start_probability=0.03, longest=24):
    """Random bursts of input gaps, roughly a fifth of all cycles."""
    pattern = np.zeros(cycles, bool)
    cycle = 0
    while cycle < cycles:
        if rng.random() < start_probability:
            length = int(rng.integers(1, longest + 1))
            pattern[cycle:cycle + length] = True
            cycle += length
        cycle += 1
    return pattern


def random_ready(cycles, rng, probability=0.85):
    return (rng.random(cycles) < probability).astype(int)


def compare_beats(seen, expected, first_expected=0):
    """Compare recorded beats with model beats, field by field; return the mismatches."""
    problems = []
    for n, beat in enumerate(seen):
        k = first_expected + n
        if k >= len(expected):
            problems.append(f"beat {n} (cycle {beat.cycle}) is beyond the {len(expected)} expected beats")
            break
        want = expected[k]
        if beat.lanes is None:
            problems.append(f"beat {n} (cycle {beat.cycle}, model beat {k}) has unknown bits: {beat.raw}")
            continue
        got = {"lanes": [tuple(lane) for lane in beat.lanes], "last": bool(beat.last),
               "pkt_first": bool(beat.pkt_first), "pkt_last": bool(beat.pkt_last),
               "early_end": bool(beat.early_end)}
        wanted = {"lanes": [tuple(lane) for lane in want["lanes"]], "last": bool(want["last"]),
                  "pkt_first": bool(want["pkt_first"]), "pkt_last": bool(want["pkt_last"]),
                  "early_end": bool(want["early_end"])}
        if got != wanted:
            fields = [name for name in got if got[name] != wanted[name]]
            problems.append(f"beat {n} (cycle {beat.cycle}, model beat {k}) differs in {fields}: "
                            f"seen {got}, expected {wanted}")
    return problems
