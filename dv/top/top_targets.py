"""Target measurements through the top level."""

import json
from dataclasses import dataclass, field

import numpy as np

import top_packets as tp
from top_env import MAX_CYCLES, REGS

try:
    from ck_model import air, channel, rx
    from measure_frequency import increment_hz
    MODEL_ERROR = None
except ImportError as error:
    air = channel = rx = increment_hz = None
    MODEL_ERROR = f"reference model not importable ({error})"

SIDX_MOD = 1 << 16
SNR_DB = 10.0
LEAD = 700
TAIL = 300
SAMPLING_TAIL = 1400
READ_MARGIN = 40

# Offset sweep in 0.5 MHz steps and the coarse estimator's wrap edges
SWEEP_HZ = [float(value) for value in np.arange(-16, 17) * 0.5e6]
WRAP_EDGES_HZ = [8.98e6, -8.98e6]
CI_OFFSETS_HZ = [-8.98e6, -8e6, 2.5e6, 8e6, 8.98e6]

GROUP_DECISION = (REGS.REG_RES_COARSE, REGS.REG_RES_THETA1, REGS.REG_RES_THETA2, REGS.REG_RES_ESTIMATE,
                  REGS.REG_RES_FAIL)
GROUP_PACKET = (REGS.REG_RES_RESIDUAL, REGS.REG_RES_EXP, REGS.REG_RES_SLIPS, REGS.REG_RES_SMOOTH)
NAMES = {REGS.REG_RES_COARSE: "RES_COARSE", REGS.REG_RES_THETA1: "RES_THETA1", REGS.REG_RES_THETA2: "RES_THETA2",
         REGS.REG_RES_ESTIMATE: "RES_ESTIMATE", REGS.REG_RES_FAIL: "RES_FAIL", REGS.REG_RES_RESIDUAL: "RES_RESIDUAL",
         REGS.REG_RES_EXP: "RES_EXP", REGS.REG_RES_SLIPS: "RES_SLIPS", REGS.REG_RES_SMOOTH: "RES_SMOOTH"}


def require_model():
    if MODEL_ERROR is not None:
        raise AssertionError(f"cannot compute expected values: {MODEL_ERROR}")
    tp.require_model()


def measure_config(num_data):
    """The model measurements' settings, which are the register reset values."""
    return tp.reset_config(num_data)


@dataclass
class Slot:
    """One packet of a run: where it starts in the capture and the channel behind it."""
    label: str
    start: int
    packet: object
    capture: object
    profile: str
    offset_hz: float = 0.0

    @property
    def ls1_body(self):
        return self.start + self.packet.ls1_body

    @property
    def end(self):
        return self.start + len(self.packet.samples)

    def isi_free(self):
        """Window starts inside the ISI-free part of the LS1 prefix, both ends included."""
        first = min(p.first for p in self.capture.profiles)
        last = max(p.first + p.spread for p in self.capture.profiles)
        return self.ls1_body + last - self.packet.cp, self.ls1_body + first


@dataclass
class Run:
    """Packets placed back to back in one stimulus file, with the model's view of them."""
    slots: list
    samples: np.ndarray
    config: object
    result: object = None
    reads: list = field(default_factory=list)

    @property
    def cycles(self):
        return self.samples.shape[1] // 2


def build_run(tables, specs, config, tail=TAIL):
    """Put each (label, profile, offset, seed, index, ppm, snr, modulation) packet in its own slot."""
    rows = []
    slots = []
    position = 0
    for label, profile, offset, seed, index, ppm, snr, modulation in specs:
        packet = air.transmit(tables, config.num_data, modulation=modulation, lead=LEAD, tail=tail,
                              seed=seed + "/payload", packet=index)
        capture = channel.receive(packet, num_ant=1, profile=profile, snr_db=snr, offset_hz=offset, ppm=ppm,
                                  seed=seed, index=index)
        samples = tp.even(capture.samples)
        slots.append(Slot(label=label, start=position, packet=packet, capture=capture, profile=profile,
                          offset_hz=offset))
        rows.append(samples)
        position += samples.shape[1]
    samples = np.concatenate(rows, axis=1)
    assert samples.shape[1] // 2 <= MAX_CYCLES, f"run of {samples.shape[1]} samples exceeds the harness"
    return Run(slots=slots, samples=samples, config=config)


def split_runs(specs, slot_samples):
    """Group packet specs into runs that fit the harness's stimulus memory."""
    per_run = max(1, (2 * MAX_CYCLES - 2) // slot_samples)
    return [specs[n:n + per_run] for n in range(0, len(specs), per_run)]


def decision_cycle(packet, config):
    """Cycle of the fine-timing decision, as the model's acquisition places it."""
    settings = config.timing
    decision = packet.decision
    m_s = ((decision.theta1 + config.period + settings.tol) >> 1) + max(1, settings.nc) // 2 + 256
    m_c = ((decision.p1 + config.period) >> 1) + 256
    return max(rx.rot_cycle(m_s) + rx.TIMING_S_LATENCY, rx.rot_cycle(m_c) + rx.TIMING_CHECK_LATENCY)


def acquisition_cycles(result):
    return [rx.smp_cycle(sample) for kind, sample in result.events if kind == "acq_valid"]


def decision_words(packet):
    decision = packet.decision
    return {REGS.REG_RES_COARSE: int(packet.angle) & 0xFFFF,
            REGS.REG_RES_THETA1: int(decision.theta1) % SIDX_MOD,
            REGS.REG_RES_THETA2: int(decision.theta2) % SIDX_MOD,
            REGS.REG_RES_ESTIMATE: int(decision.estimate) % SIDX_MOD,
            REGS.REG_RES_FAIL: int(decision.reason)}


def packet_words(packet):
    late = sum(1 for _, is_late, _ in packet.slips if is_late)
    early = len(packet.slips) - late
    return {REGS.REG_RES_RESIDUAL: int(packet.estimate.delta) & 0xFFFFFFFF,
            REGS.REG_RES_EXP: int(packet.exponent),
            REGS.REG_RES_SLIPS: min(late, 255) << REGS.RES_SLIPS_LATE_SHIFT
            | min(early, 255) << REGS.RES_SLIPS_EARLY_SHIFT,
            REGS.REG_RES_SMOOTH: int(packet.estimate.smooth_set)}


@dataclass
class Read:
    """Result registers read at one cycle of a run, with the model's words."""
    cycle: int
    packet: int
    words: dict
    seen: dict = field(default_factory=dict)

    @property
    def problems(self):
        return [f"{NAMES[address]} reads {self.seen.get(address, 0):#x}, model {value:#x}"
                for address, value in self.words.items() if self.seen.get(address) != value]


def plan_reads(run):
    """Place two reads per packet where the model holds its result registers steady.

    The decision group is read between a packet's decision and the next
    acquisition, and the group that the channel estimator, FFT and slips
    write is read after the packet's last beat and before the next decision.
    The packets overlap in the pipeline, so no single cycle suits both.
    A read at cycle None is made after the run has drained.
    """
    result = run.result
    config = run.config
    acquisitions = acquisition_cycles(result)
    decisions = [decision_cycle(packet, config) for packet in result.packets]
    last_beat = {}
    for cycle, beat in result.stream:
        last_beat[beat["packet"]] = cycle
    reads = []
    for n, packet in enumerate(result.packets):
        later = [cycle for cycle in acquisitions if cycle > decisions[n]]
        cycle = later[0] - READ_MARGIN if later else None
        assert cycle is None or cycle >= decisions[n] + READ_MARGIN, (
            f"packet {n}: decision at cycle {decisions[n]} leaves no room before the next acquisition")
        reads.append(Read(cycle=cycle, packet=n, words=decision_words(packet)))
        if not packet.decision.ok or packet.estimate is None or n not in last_beat:
            continue
        cycle = last_beat[n] + READ_MARGIN
        if n + 1 < len(result.packets):
            assert cycle + READ_MARGIN <= decisions[n + 1], (
                f"packet {n}: last beat at cycle {last_beat[n]} is too close to the next decision")
        else:
            cycle = None
        reads.append(Read(cycle=cycle, packet=n, words=packet_words(packet)))
    run.reads = sorted(reads, key=lambda read: (read.cycle is None, read.cycle or 0))
    return run.reads


def expect_run(run, tables):
    """Receive the run in the model and tag each delivered beat with its packet."""
    require_model()
    run.result = rx.receive(run.samples, tables, run.config)
    owner = beat_owners(run)
    assert len(owner) == len(run.result.beats), "model beats do not add up over its packets"
    for (_, beat), n in zip(run.result.stream, owner):
        beat["packet"] = n
    return run.result


def slot_of(run, sample):
    for n, slot in enumerate(run.slots):
        if slot.start <= sample < slot.end:
            return n
    return len(run.slots) - 1


def beat_owners(run):
    owner = []
    for n, packet in enumerate(run.result.packets):
        owner += [n] * len(packet.beats)
    return owner


def packet_outcomes(run, beat_problems):
    """Per slot: the model's packet, the RTL's decision words, and whether everything matched."""
    owner = beat_owners(run)
    bad_beats = {owner[k] if k < len(owner) else -1 for k in beat_problems}
    outcomes = []
    for n, slot in enumerate(run.slots):
        packets = [k for k, p in enumerate(run.result.packets) if slot_of(run, p.trigger) == n]
        chosen = next((k for k in packets if run.result.packets[k].decision.ok), packets[0] if packets else None)
        reads = [read for read in run.reads if read.packet in packets]
        identical = all(not read.problems for read in reads) and not (set(packets) & bad_beats)
        decision = next((read for read in reads if read.packet == chosen and REGS.REG_RES_ESTIMATE in read.words),
                        None)
        outcomes.append({"slot": n, "label": slot.label, "model": chosen, "packets": packets, "read": decision,
                         "identical": identical})
    return outcomes


def unwrap(index, near):
    """Absolute sample position of a 16-bit sample index, taken nearest to a known position."""
    return near + ((index - near + SIDX_MOD // 2) % SIDX_MOD) - SIDX_MOD // 2


def window_outcome(slot, ok, estimate, backoff):
    """Judge an LS1 window start against the slot's ISI-free range."""
    if ok is None:
        return "missed", None
    if not ok:
        return "sync_fail", None
    start = unwrap(estimate, slot.ls1_body) - backoff
    low, high = slot.isi_free()
    if start < low:
        return "early", start
    if start > high:
        return "late", start
    return "inside", start


def write_summary(path, summary):
    path.write_text(json.dumps(summary, indent=1, sort_keys=True))


def evm_db(beats, data, out_scale):
    """EVM of delivered data symbols against the transmitted points, in dB."""
    values = np.array([lane[0] + 1j * lane[1] for beat in beats for lane in beat.lanes])
    values = values.reshape(data.shape) / (out_scale * 128 * np.sqrt(2))
    return 10 * np.log10(np.sum(np.abs(values - data) ** 2) / np.sum(np.abs(data) ** 2))
