"""Packet stimulus, receiver settings and expected values from the reference model."""

from dataclasses import dataclass, field

import numpy as np

from top_env import REGS, pairs_from_samples, spread_with_gaps

try:
    from ck_model import air, channel, measure, rx
    MODEL_ERROR = None
except ImportError as error:
    air = channel = measure = rx = None
    MODEL_ERROR = f"reference model not importable ({error})"

SIDX_MOD = 1 << 16


def require_model():
    """Fail with a clear reason when the model's receiver cannot give expected values."""
    if MODEL_ERROR is not None:
        raise AssertionError(f"cannot compute expected values: {MODEL_ERROR}")
    for name in ("receive", "receive_packets", "RxConfig"):
        if not hasattr(rx, name):
            raise AssertionError(f"cannot compute expected values: ck_model.rx has no {name}")


def reset_config(num_data):
    """The register reset settings for one antenna, as the model's measurements take them."""
    require_model()
    args = measure.parser("top-level packet", 1).parse_args([])
    return measure.config_from(args, num_data=num_data)


def settings(num_ant, cp_long=0, num_data=4, nc=48, backoff=8, tol=16, offset=-32, length=None):
    """Receiver settings used by the packet tests, valid under the commit check."""
    config = rx.RxConfig(cp_long=cp_long, num_data=num_data)
    config.ant_mask = (1 << num_ant) - 1
    config.timing.nc = nc
    config.timing.backoff = backoff
    config.timing.tol = tol
    config.timing.search_offset = offset
    longest = min(config.period - nc - 2 * tol, config.period - backoff - tol)
    config.timing.search_len = length if length is not None else longest

    # Keep most weights below saturation so that the weight bits are compared
    config.eq.weight_scale = 1
    return config


def packet_capture(tables, num_ant, config, seed, packet=0, lead=300, tail=0, snr_db=25.0, offset_hz=1.5e6,
                   profile="indoor", modulation="16qam", ppm=0.0, dead=(), dead_mode="noise"):
    """One packet through the model's channel: multipath, carrier and sampling offsets, noise, dead antennas."""
    cp = 128 if config.cp_long else 64
    sent = air.transmit(tables, config.num_data, cp=cp, modulation=modulation, seed=seed, packet=packet,
                        lead=lead, tail=tail)
    captured = channel.receive(sent, num_ant=num_ant, profile=profile, snr_db=snr_db, offset_hz=offset_hz,
                               ppm=ppm, seed=seed, index=packet, dead=dead, dead_mode=dead_mode)
    return captured.samples


def constant_antenna(samples, antenna, value):
    """Replace one antenna's samples by a constant, as a converter stuck at one code gives."""
    out = np.array(samples, dtype=complex)
    out[antenna] = value
    return out


def overdrive(samples, gains):
    """Scale each antenna by its gain and saturate to 12 bits, as an overdriven converter does."""
    return np.array([channel.quantize(np.asarray(row, dtype=complex), gain) for row, gain in zip(samples, gains)])


def saturated_counts(samples, mask):
    """Saturated sample cycles of each antenna, from the model's input stage."""
    require_model()
    return rx.saturated_pairs(samples, mask)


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
    cuts: list = field(default_factory=list)
    stream: list = field(default_factory=list)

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
    def overruns(self):
        """Cycles in which the framer cut at least one packet."""
        return len({cycle for cycle, _, _ in self.cuts})

    @property
    def packets_done(self):
        return sum(1 for kind, _ in self.events if kind == "pkt_end")


def expected_single(samples, tables, config):
    require_model()
    result = rx.receive(samples, tables, config)
    return Expected(beats=result.beats, packets=result.packets, events=result.events,
                    configs=[config] * max(1, len(result.packets)), cuts=result.cuts,
                    stream=[beat for _, beat in result.stream])


def expected_sequence(samples, tables, configs):
    """Receive packets with their own committed settings, one config per detected packet."""
    require_model()
    result = rx.receive_packets(samples, tables, configs)
    return Expected(beats=result.beats, packets=result.packets, events=result.events, configs=result.configs,
                    cuts=result.cuts, stream=[beat for _, beat in result.stream])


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
        REGS.REG_RES_SMOOTH: int(packet.estimate.smooth_set),
    }


def stimulus(samples, mask, gap_pattern=None):
    """Per-cycle valid masks and pairs of a capture, with optional input gaps."""
    parts = pairs_from_samples(even(samples))
    if gap_pattern is None:
        return np.full(len(parts), mask), parts
    return spread_with_gaps(parts, gap_pattern, mask)


def insert_cycles(parts, inserted, mask, rng):
    """Per-cycle valids and pairs with extra cycles inserted before chosen pairs.

    inserted maps a pair index to the valid masks of the cycles placed before
    it. Every other cycle carries its pair with mask. An inserted cycle
    carries random data, which the receiver must ignore.
    """
    beyond = [pair for pair in inserted if not 0 <= pair < len(parts)]
    assert not beyond, f"cycles inserted before pairs {beyond}, past the {len(parts)} pairs of the capture"
    valid = []
    out = []
    for index in range(len(parts)):
        for extra in inserted.get(index, ()):
            valid.append(extra)
            out.append(rng.integers(-2048, 2048, size=parts.shape[1:]))
        valid.append(mask)
        out.append(parts[index])
    return np.array(valid), np.array(out)


def gap_cycles(gaps):
    """Inserted cycles of (pair, length) gaps, every valid low."""
    inserted = {}
    for pair, length in gaps:
        inserted.setdefault(pair, []).extend([0] * length)
    return inserted


def mismatch_cycles(rng, mask, count):
    """Valid masks of cycles in which the antennas of mask disagree, each a proper non-empty subset."""
    subsets = [s for s in range(1, mask) if s & mask == s]
    assert subsets, "a valid disagreement needs two antennas in the mask"
    return [int(rng.choice(subsets)) for _ in range(count)]


def gapped(samples, mask, gaps, seed):
    """Per-cycle valids and pairs of a capture with (pair, length) gaps."""
    return insert_cycles(pairs_from_samples(even(samples)), gap_cycles(gaps), mask, np.random.default_rng(seed))


def event_cycles(expected):
    """Cycles of each received packet's acquisition events, counted as pairs on the antenna ports.

    Without input gaps the antenna ports carry pair c in cycle c, so these
    cycles also name the pairs around which a test places its gaps.
    """
    require_model()
    accumulations = [sample // 2 for kind, sample in expected.events if kind == "acq_valid"]
    marks = []
    for n, packet in enumerate(expected.packets):
        if not packet.decision.ok or not packet.windows:
            continue
        corrections = [track.cycle - rx.TRACK_RESULT_LATENCY + rx.TRACK_CORRECTION_LATENCY
                       for track in packet.tracks if track.correction is not None]
        marks.append({
            "trigger": packet.trigger // 2,
            "acc_end": [pair for pair in accumulations if pair >= packet.trigger // 2][0],
            "fall": packet.fall // 2,
            "ls1": packet.decision.start // 2,
            "ls2": packet.windows[1].start // 2 if len(packet.windows) > 1 else None,

            # Issue of the LS1 window, two cycles after the fine-timing decision
            "decision": packet.windows[0].issue - 2,
            "corrections": corrections,
            "slip_requests": [track.cycle for track in packet.tracks if track.slip_late is not None],
            "slipped_issues": [window.issue for window in packet.windows if window.slip],
            "end": packet.end // 2 if packet.end is not None else None,
            "rearm": packet.rearm,
        })
    return marks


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
