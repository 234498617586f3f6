"""Transaction-level receiver."""

from dataclasses import dataclass, field

import numpy as np

from . import common, detect, derotate, equalize, fft, out_buffer, timing
from .chest import ChestSettings, estimate
from .detect import DetectSettings
from .equalize import EqualizeSettings
from .fixed import as_int, wrap_unsigned
from .timing import TimingSettings
from .pilot_track import Tracker, TrackSettings, normalizer, pilot_angles

# Cycle offsets of the units: the input stage's from the antenna ports, the
# detector's and derotator's from the pair on smp_*, as their sections count them
INPUT_LATENCY = 2
DEROTATE_LATENCY = 13
DETECT_EVENT_LATENCY = 22
DETECT_ACQ_LATENCY = 44
TIMING_S_LATENCY = 32
TIMING_CHECK_LATENCY = 24
TIMING_OPEN_SLACK = 10
WINDOW_LATENCY = 4
SYMBOL_READY_LATENCY = 2
CHEST_CORRECTION_LATENCY = 238
CORRECTION_SETUP = 5
PILOT_QUEUE_LATENCY = 4
TRACK_RESULT_LATENCY = 53
TRACK_CORRECTION_LATENCY = 57
PASS_DELAY = 80
CH_RD_LATENCY = 2
EQUALIZE_LATENCY = 25


def smp_cycle(sample):
    """Cycle in which the pair holding a sample is presented on smp_*."""
    return (sample >> 1) + INPUT_LATENCY


def rot_cycle(pair):
    return pair + INPUT_LATENCY + DEROTATE_LATENCY


@dataclass
class RxConfig:
    cp_long: int = 0
    num_data: int = 8
    fft_shift: int = fft.DEFAULT_SCHEDULE
    ant_mask: int = 0xF
    detect: DetectSettings = field(default_factory=DetectSettings)
    timing: TimingSettings = field(default_factory=TimingSettings)
    chest: ChestSettings = field(default_factory=ChestSettings)
    track: TrackSettings = field(default_factory=TrackSettings)
    eq: EqualizeSettings = field(default_factory=EqualizeSettings)

    @property
    def period(self):
        return 640 if self.cp_long else 576


@dataclass
class Window:
    kind: str
    index: int
    start: int
    issue: int
    slip: bool
    version: int
    last: bool


@dataclass
class PacketResult:
    trigger: int
    fall: int
    angle: int
    incr: int
    decision: timing.TimingDecision
    windows: list = field(default_factory=list)
    changes: list = field(default_factory=list)
    slips: list = field(default_factory=list)
    estimate: object = None
    tracks: list = field(default_factory=list)
    symbols: list = field(default_factory=list)
    overflow: list = field(default_factory=list)
    exponent: int = 0
    beats: list = field(default_factory=list)
    end: int = None
    rearm: int = None


@dataclass
class RxResult:
    events: list = field(default_factory=list)
    packets: list = field(default_factory=list)
    configs: list = field(default_factory=list)
    beats: list = field(default_factory=list)
    stream: list = field(default_factory=list)
    drops: list = field(default_factory=list)
    early_end_lost: list = field(default_factory=list)
    saturated: list = field(default_factory=list)


@dataclass
class FramerState:
    """Issue cycle and packet period of the latest window of any packet."""
    last_issue: int = None
    last_period: int = None


def saturated_pairs(samples, ant_mask):
    """Sample cycles per antenna in which either sample has a full-scale component."""
    samples = np.atleast_2d(np.asarray(samples))
    counts = []
    for a, row in enumerate(samples):
        parts = np.concatenate([row.real, row.imag]).reshape(2, -1)
        full = ((parts == -2048) | (parts == 2047)).any(axis=0)
        pairs = full[:len(full) // 2 * 2].reshape(-1, 2).any(axis=1)
        counts.append(int(pairs.sum()) if (ant_mask >> a) & 1 else 0)
    return counts


def _masked(samples, ant_mask):
    samples = np.atleast_2d(np.asarray(samples))
    out = samples.copy()
    for a in range(samples.shape[0]):
        if not (ant_mask >> a) & 1:
            out[a] = 0
    return out


def _window_phase(rotation_first, incr, changes, start):
    """32-bit phase and version of samples start .. start + 511 under all landed changes."""
    n = start + np.arange(fft.FFT_N)
    phase = as_int(wrap_unsigned(incr, 32)) * (n - rotation_first + 1)
    version = np.zeros(fft.FFT_N, np.int64)
    for boundary, delta in changes:
        steps = np.maximum(0, n - max(boundary, rotation_first) + 1)
        phase = phase - (int(wrap_unsigned(delta, 32)) * steps) % (1 << 32)
        version += n >= boundary
    return phase % (1 << 32), version % 16


def _landed(corrections, boundaries):
    """Changes (boundary, summed delta) that the derotator applies for the corrections so far.

    A boundary presented in cycle p takes the pending sum when a correction
    from cycle p - 5 or earlier waits and none arrived in cycles p - 4 to p - 1.
    """
    changes = []
    waiting = sorted(corrections)
    for boundary in boundaries:
        p = smp_cycle(boundary)
        ready = [c for c in waiting if c[0] <= p - CORRECTION_SETUP]
        settling = [c for c in waiting if p - CORRECTION_SETUP < c[0] < p]
        if ready and not settling:
            changes.append((boundary, sum(delta for _, delta in ready)))
            waiting = [c for c in waiting if c not in ready]
    return changes


def beat_pairs(bins):
    """Pass pair that completes each beat, the pair of its higher bin."""
    return (np.asarray(bins)[1::2] + 200) // 2


def pilot_exit_cycles(pilot_mask, first_output):
    """Cycles in which the bin store hands each pilot of a symbol to the tracker."""
    cycles = []
    for j, k in enumerate(fft.bitrev(np.arange(fft.LANE_N), 8)):
        for n in (int(k), int(k) + fft.LANE_N):
            if pilot_mask[n]:
                earliest = first_output + j + PILOT_QUEUE_LATENCY
                cycles.append(max(earliest, cycles[-1] + 1) if cycles else earliest)
    return cycles


def prepare(samples, tables, config):
    """Mask the antennas and compute the detector's metrics once for a capture."""
    masked = _masked(samples, config.ant_mask)
    return masked, detect.metrics(masked, tables.short_coef, config.detect)


def acquire(masked, tables, config, metrics, search=0):
    """Detect one packet from sample search on and decide its fine timing.

    Returns the detector's events, the packet record (None when no
    acquisition completes), the first derotated sample and the decision cycle.
    """
    period = config.period
    hold = max(1, config.detect.plateau_hold)
    found = detect.detect(masked, tables.short_coef, config.detect, start=search,
                          angle_of=lambda x, y: common.cordic_angle(x, y, 20, 16), met=metrics)
    events = [(event.kind, event.sample) for event in found.events]
    acq = found.acquisition
    if acq is None:
        return events, None, None, None

    # Derotate from the first pair after acq_valid
    acq_cycle = smp_cycle(acq.acc_end) + DETECT_ACQ_LATENCY
    first = 2 * (acq_cycle + 1 - INPUT_LATENCY)
    rotated, _ = derotate.derotate(masked, first, acq.incr)

    # Decide the fine timing
    settings = config.timing
    settings.cp_long = config.cp_long
    fall_cycle = smp_cycle(acq.fall + hold - 1) + DETECT_EVENT_LATENCY
    theta_s = acq.fall + settings.search_offset
    late = fall_cycle > rot_cycle((theta_s >> 1) + 256) + TIMING_OPEN_SLACK
    try:
        decision = timing.fine_timing(rotated, tables.long_coef, acq.fall, settings, late=late)
    except ValueError:
        return events, None, None, None
    m_s = ((decision.theta1 + period + settings.tol) >> 1) + max(1, settings.nc) // 2 + 256
    m_c = ((decision.p1 + period) >> 1) + 256
    decision_cycle = max(rot_cycle(m_s) + TIMING_S_LATENCY, rot_cycle(m_c) + TIMING_CHECK_LATENCY)
    packet = PacketResult(trigger=acq.trigger, fall=acq.fall, angle=acq.angle, incr=acq.incr,
                          decision=decision)
    return events, packet, first, decision_cycle


def receive(samples, tables, config, ready=None, enable=None):
    """Receive every packet of a capture of 12-bit samples, one row per antenna.

    Sample n of every row is taken in the sample cycle that carries pair
    n >> 1, with the input valid high in every cycle from reset on. Every
    packet is received with the one configuration given.
    """
    return receive_packets(samples, tables, [config], ready=ready, enable=enable)


def receive_packets(samples, tables, configs, ready=None, enable=None):
    """Receive a capture with one committed configuration per packet.

    Packet i, counted over the acquisitions that reach a fine-timing
    decision, is detected and run with configs[i]. The last configuration
    stays committed for every later packet. ready and enable give
    m_axis_tready and enable per cycle, as a sequence indexed by cycle or a
    dict, high where absent. Cycle c is the cycle in which the antenna ports
    carry pair c. Enable acts on the symbol buffer only.
    """
    configs = list(configs)
    count = np.atleast_2d(np.asarray(samples)).shape[1]
    norm = normalizer(tables.pilot_bins)
    result = RxResult(saturated=saturated_pairs(samples, configs[0].ant_mask))
    prepared = {}
    framer = FramerState()
    search = 0

    while True:
        config = configs[min(len(result.packets), len(configs) - 1)]
        key = (config.ant_mask, repr(config.detect))
        if key not in prepared:
            prepared[key] = prepare(samples, tables, config)
        masked, metrics = prepared[key]

        # Acquire the next packet
        events, packet, first, decision_cycle = acquire(masked, tables, config, metrics, search)
        result.events.extend(events)
        if packet is None:
            break
        result.packets.append(packet)
        result.configs.append(config)
        decision = packet.decision
        if not decision.ok:
            result.events.append(("sync_fail", decision.start))
            search = 2 * (decision_cycle + 1 - INPUT_LATENCY)
            continue

        # Run it and re-arm once its last sample has entered
        _run_packet(masked, tables, config, norm, packet, first, decision_cycle, framer)
        result.beats.extend(packet.beats)
        packet.end, packet.rearm = packet_end(packet, config, decision_cycle)
        if packet.end > count:
            break
        result.events.append(("pkt_end", packet.end))
        search = 2 * (packet.rearm - INPUT_LATENCY)

    return _deliver(result, ready, enable)


def _low_cycles(pattern):
    """Cycles in which a per-cycle pattern, a sequence or a dict, is low."""
    if pattern is None:
        return []
    items = pattern.items() if isinstance(pattern, dict) else enumerate(pattern)
    return [cycle for cycle, level in items if not level]


def _deliver(result, ready=None, enable=None):
    """Pass the beats through the symbol buffer under the ready and enable patterns."""
    if not result.beats:
        return result
    arrivals = {beat["cycle"]: beat for beat in result.beats}
    stalled = _low_cycles(ready)
    disabled = _low_cycles(enable)
    cycles = max([max(arrivals)] + stalled + disabled) + 2 * out_buffer.DEPTH + 8
    transfers, drops, lost = out_buffer.run(arrivals, cycles, ready=dict.fromkeys(stalled, False),
                                            enable=dict.fromkeys(disabled, False))
    result.stream = [(cycle, dict(beat, early_end=early_end)) for cycle, beat, early_end in transfers]
    result.drops = drops
    result.early_end_lost = lost
    return result


def packet_end(packet, config, decision_cycle):
    """Re-arm index R and the cycle of ``rearm``.

    The sequencer steps a bound from dec_start_sidx + backoff + 512 one period
    at a time, num_data + 1 times, each step in a cycle in which the input has
    passed the bound, and re-arms in the cycle after the final bound R is
    passed. R counts the slips acknowledged at least one cycle before that.
    """
    period = config.period
    base = packet.decision.start + config.timing.backoff + fft.FFT_N

    def passed(bound):
        return smp_cycle(bound - 1) + 1

    slips = [(cycle, 1 if late else -1) for cycle, late, _ in packet.slips]
    moved = sum(step for _, step in slips)
    while True:
        cycle = decision_cycle
        for j in range(config.num_data + 1):
            cycle = max(cycle + 1, passed(base + j * period))
        end = base + (config.num_data + 1) * period + moved
        final = max(cycle + 1, passed(end))
        counted = sum(step for accepted, step in slips if accepted + 1 <= final - 1)
        if counted == moved:
            return end, final + 1
        moved = counted


def packet_slip_total(packet):
    return sum(1 if late else -1 for _, late, _ in packet.slips)


def pilot_entry_cycles(arrivals, complete, released=None):
    """Cycles in which held data pilots enter the angle measurement.

    A pilot is released one cycle after it arrives, one cycle after the pilot
    before it, and not before the estimate set is complete; it enters one
    cycle after its release. Returns the entries and the last release.
    """
    entries = []
    for arrival in arrivals:
        release = max(arrival + 1, complete)
        if released is not None:
            release = max(release, released + 1)
        entries.append(release + 1)
        released = release
    return entries, released


def _run_packet(samples, tables, config, norm, packet, first, decision_cycle, framer):
    """Issue the windows of one packet and run them through the units below the framer."""
    period = config.period
    decision = packet.decision
    count = config.num_data + 2
    boundaries = [decision.start + k * period for k in range(count)]
    corrections = []
    pending_slips = []
    offset = 0
    ls1 = None
    complete = None
    released = None
    tracker = Tracker(settings=config.track, norm=norm, pilot_bins=tables.pilot_bins)
    tracker.settings.cp_long = config.cp_long
    tracker.settings.ant_mask = config.ant_mask
    config.chest.cp_long = config.cp_long
    config.eq.ant_mask = config.ant_mask

    for k in range(count):
        # Find the issue cycle, taking slips accepted before it
        slip_flag = False
        while True:
            start = decision.start + k * period + offset
            last_pair = (start + fft.FFT_N - 1) >> 1
            issue = max(decision_cycle + 2, rot_cycle(last_pair) + 2)
            if framer.last_issue is not None:
                issue = max(issue, framer.last_issue + framer.last_period // 2)
            due = [slip for slip in pending_slips if slip[0] < issue]
            if not due:
                break
            for slip in due:
                pending_slips.remove(slip)
                offset += 1 if slip[1] else -1
                slip_flag = True
                packet.slips.append((slip[0], slip[1], k))
                issue = max(issue, slip[0] + 2)
            start = decision.start + k * period + offset
            last_pair = (start + fft.FFT_N - 1) >> 1
            issue = max(issue, rot_cycle(last_pair) + 2)
            if not [slip for slip in pending_slips if slip[0] < issue]:
                break
        if start + fft.FFT_N > samples.shape[1]:
            break
        framer.last_issue = issue
        framer.last_period = period

        # Derotate and transform the window of every antenna
        changes = _landed(corrections, boundaries)
        packet.changes = changes
        phase, version = _window_phase(first, packet.incr, changes, start)
        window = np.array([derotate.rotate(row[start:start + fft.FFT_N], phase) for row in samples])
        spectrum = fft.fft(window.real, window.imag, config.fft_shift)
        packet.exponent = spectrum.exponent
        packet.overflow.append(bool(spectrum.overflow.any()))
        kind = "ls1" if k == 0 else "ls2" if k == 1 else "data"
        tag = Window(kind=kind, index=max(0, k - 2), start=start, issue=issue, slip=slip_flag,
                     version=int(version[0]), last=k == count - 1)
        packet.windows.append(tag)
        output = issue + WINDOW_LATENCY + fft.LATENCY
        ready = output + fft.LANE_N - 1 + SYMBOL_READY_LATENCY

        # Estimate the channel from the long symbols
        if kind == "ls1":
            ls1 = spectrum
            continue
        if kind == "ls2":
            packet.estimate = estimate(ls1.re, ls1.im, spectrum.re, spectrum.im, tables.long_qpsk,
                                       config.chest, config.ant_mask)
            cycle = ready + CHEST_CORRECTION_LATENCY
            corrections.append((cycle, packet.estimate.delta))
            tracker.start(packet.estimate.delta)
            complete = cycle + 1
            continue

        # Track the pilots of a data symbol once the estimate set is complete
        pilots = np.mod(tables.pilot_bins, 512)
        h_re = packet.estimate.h_re[:, pilots]
        h_im = packet.estimate.h_im[:, pilots]
        theta = pilot_angles(spectrum.re[:, pilots], spectrum.im[:, pilots], h_re, h_im,
                             tables.pilot_qpsk, config.ant_mask)
        track = tracker.step(tag.index, theta, tag.version, tag.slip)
        entries, released = pilot_entry_cycles(pilot_exit_cycles(tables.pilot_mask, output), complete, released)
        track.cycle = entries[-1] + TRACK_RESULT_LATENCY
        packet.tracks.append(track)
        if track.correction is not None:
            corrections.append((entries[-1] + TRACK_CORRECTION_LATENCY, track.correction))
        if track.slip_late is not None:
            pending_slips.append((track.cycle, track.slip_late))

        # Equalize with the tracker result present before the pass
        track.applied = track.cycle <= ready + PASS_DELAY - 1
        symbol = equalize.equalize(spectrum.re, spectrum.im, packet.estimate.h_re, packet.estimate.h_im,
                                   tables.pilot_mask, config.eq, track.phase if track.applied else 0,
                                   track.slope if track.applied else 0, spectrum.exponent)
        packet.symbols.append(symbol)

        # Pack the beats
        first_pair = ready + PASS_DELAY + CH_RD_LATENCY + EQUALIZE_LATENCY
        for beat, pair in zip(equalize.beats(symbol, tag.index == 0, tag.last), beat_pairs(symbol.bins)):
            beat["cycle"] = first_pair + pair + 1
            packet.beats.append(beat)
