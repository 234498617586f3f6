"""Transaction-level receiver."""

from dataclasses import dataclass, field

import numpy as np

from . import common, detect, derotate, equalize, fft, framer as framing, out_buffer, strobes, timing
from .chest import ChestSettings, estimate
from .detect import DetectSettings
from .equalize import EqualizeSettings
from .fixed import as_int, wrap_unsigned
from .timing import TimingSettings
from .pilot_track import Tracker, TrackSettings, normalizer, pilot_angles

# Cycle offsets of the units: the input stage's from the antenna ports, the
# derotator's from the pair on smp_*, as their sections count them
INPUT_LATENCY = 2
DEROTATE_LATENCY = 13
TIMING_S_LATENCY = 32
TIMING_CHECK_LATENCY = 24
WINDOW_LATENCY = 4
SYMBOL_READY_LATENCY = 2
CHEST_CORRECTION_LATENCY = 238
PILOT_QUEUE_LATENCY = 4
TRACK_RESULT_LATENCY = 53
TRACK_CORRECTION_LATENCY = 57
PASS_DELAY = 80
CH_RD_LATENCY = 2
EQUALIZE_LATENCY = 25

# Rules counted in samples, so that input gaps change no result
ORIGIN_PAIRS = derotate.ORIGIN_PAIRS
LANDING_WINDOWS = derotate.LAND_DISTANCE
MASK_SWITCH_PAIRS = 2
PIDX_W = 15
CHEST_WINDOW = 1


def smp_cycle(sample):
    """Cycle in which the pair holding a sample is presented on smp_*."""
    return (sample >> 1) + INPUT_LATENCY


def rot_cycle(pair):
    return pair + INPUT_LATENCY + DEROTATE_LATENCY


def pair_difference(later, earlier):
    """Wrapping difference of two pair indices as a signed PIDX_W-bit number."""
    half = 1 << (PIDX_W - 1)
    return (later - earlier + half) % (1 << PIDX_W) - half


acquisition_origin = derotate.acquisition_origin


def opening_late(fall, plateau_hold, theta_s):
    """LATE when the pair completing the plateau fall lies after the pair completing theta_s."""
    fall_pair = (fall + max(1, plateau_hold) - 1) >> 1
    open_pair = (theta_s >> 1) + 256
    return pair_difference(fall_pair, open_pair) > 0


landing_window = derotate.landing_window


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
class Correction:
    """An NCO correction: arrival cycle, measured and landing windows, delta, and whether it was accepted."""
    cycle: int
    measured: int
    landing: int
    delta: int
    accepted: bool


@dataclass
class PacketResult:
    trigger: int
    fall: int
    angle: int
    incr: int
    decision: timing.TimingDecision
    windows: list = field(default_factory=list)
    changes: list = field(default_factory=list)
    corrections: list = field(default_factory=list)
    slips: list = field(default_factory=list)
    estimate: object = None
    tracks: list = field(default_factory=list)
    symbols: list = field(default_factory=list)
    overflow: list = field(default_factory=list)
    exponent: int = 0
    beats: list = field(default_factory=list)
    end: int = None
    rearm: int = None
    cut: tuple = None
    decided: int = None


@dataclass
class RxResult:
    events: list = field(default_factory=list)
    packets: list = field(default_factory=list)
    configs: list = field(default_factory=list)
    beats: list = field(default_factory=list)
    stream: list = field(default_factory=list)
    drops: list = field(default_factory=list)
    early_end_lost: list = field(default_factory=list)
    cuts: list = field(default_factory=list)
    saturated: list = field(default_factory=list)
    gain: strobes.GainTrace = None
    origins: list = field(default_factory=list)


@dataclass
class FramerState:
    """Issue cycle and packet period of the latest window of any packet, and the cycles that hold an issue.

    An accepted slip, a passing decision or a cut holds the issue of any
    window in the next cycle, whichever packet it belongs to.
    """
    last_issue: int = None
    last_period: int = None
    slip_cycles: set = field(default_factory=set)
    decision_cycles: set = field(default_factory=set)
    cut_cycles: set = field(default_factory=set)

    def held(self):
        return self.slip_cycles | self.decision_cycles | self.cut_cycles

    def copy(self):
        return FramerState(self.last_issue, self.last_period, set(self.slip_cycles), set(self.decision_cycles),
                           set(self.cut_cycles))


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


def _masked(samples, ant_mask, segments=None):
    """Zero every antenna where the active mask clears it.

    segments, when given, lists (first sample, mask) in sample order and
    replaces ant_mask, each mask holding until the next segment's first sample.
    """
    samples = np.atleast_2d(np.asarray(samples))
    out = samples.copy()
    if segments is None:
        segments = [(0, ant_mask)]
    ends = [first for first, _ in segments[1:]] + [samples.shape[1]]
    for (first, mask), end in zip(segments, ends):
        for a in range(samples.shape[0]):
            if not (mask >> a) & 1:
                out[a, first:end] = 0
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


def prepare(samples, tables, config, segments=None):
    """Mask the antennas and compute the detector's metrics once for a capture.

    segments, when given, lists the active masks as (first sample, mask).
    """
    masked = _masked(samples, config.ant_mask, segments)
    return masked, detect.metrics(masked, tables.short_coef, config.detect)


def acquire(masked, tables, config, metrics, search=0, origins=None):
    """Detect one packet from sample search on and decide its fine timing.

    origins, when given, lists (first sample, increment, changes) of the
    acquisitions before the search. The derotator turns the samples ahead of
    this acquisition's origin with them, and the list gains an entry for each
    ``acq_valid`` of this search. Returns the detector's events, the packet
    record (None when no acquisition completes), the first derotated sample
    and the decision cycle.
    """
    period = config.period
    hold = config.detect.plateau_hold
    found = detect.detect(masked, tables.short_coef, config.detect, start=search,
                          angle_of=lambda x, y: common.cordic_angle(x, y, 20, 16), met=metrics)
    events = [(event.kind, event.sample) for event in found.events]
    origins = [] if origins is None else origins
    origins.extend((2 * acquisition_origin(event.sample), event.value[1], ())
                   for event in found.events if event.kind == "acq_valid")
    acq = found.acquisition
    if acq is None:
        return events, None, None, None

    # Derotate from each acquisition origin, the pairs ahead of this one under the one before
    origin = acquisition_origin(acq.acc_end)
    first = 2 * origin
    settings = config.timing
    settings.cp_long = config.cp_long
    theta_s = acq.fall + settings.search_offset
    rotated = derotate.derotate_origins(masked, origins, start=max(0, theta_s))

    # Decide the fine timing
    late = opening_late(acq.fall, hold, theta_s)
    try:
        decision = timing.fine_timing(rotated, tables.long_coef, acq.fall, settings, late=late, origin=origin)
    except ValueError:
        return events, None, None, None
    m_s = ((decision.theta1 + period + settings.tol) >> 1) + max(1, settings.nc) // 2 + 256
    m_c = ((decision.p1 + period) >> 1) + 256
    decision_cycle = max(rot_cycle(m_s) + TIMING_S_LATENCY, rot_cycle(m_c) + TIMING_CHECK_LATENCY)
    packet = PacketResult(trigger=acq.trigger, fall=acq.fall, angle=acq.angle, incr=acq.incr,
                          decision=decision, decided=decision_cycle)
    return events, packet, first, decision_cycle


def receive(samples, tables, config, ready=None, enable=None):
    """Receive every packet of a capture of 12-bit samples, one row per antenna.

    Sample n of every row is taken in the sample cycle that carries pair
    n >> 1, with the input valid high in every cycle from reset on. Every
    packet is received with the one configuration given.
    """
    return receive_packets(samples, tables, [config], ready=ready, enable=enable)


def receive_packets(samples, tables, configs, ready=None, enable=None, search=0, origins=()):
    """Receive a capture with one committed configuration per packet.

    Packet i, counted over the acquisitions that reach a fine-timing
    decision, is detected and run with configs[i]. The last configuration
    stays committed for every later packet. ready and enable give
    m_axis_tready and enable per cycle, as a sequence indexed by cycle or a
    dict, high where absent. Cycle c is the cycle in which the antenna ports
    carry pair c. A pattern that clears enable follows the rules of
    ``enable.receive``. A packet's antenna mask holds from the second pair
    after the resume pair of the re-arm before it. The first configuration's
    mask holds from the start. The detector searches from sample search.
    origins lists the acquisitions before it as ``acquire`` takes them, and
    the result's origins list them with the acquisitions of this capture.
    tables is one table set, or a list with one set per enabled stretch as
    ``enable.receive`` takes it. Without a disable only its first entry is
    used.
    """
    configs = list(configs)
    if _low_cycles(enable):
        from . import enable as enabling
        return enabling.receive(samples, tables, configs, ready, enable)
    if isinstance(tables, (list, tuple)):
        tables = tables[0]
    count = np.atleast_2d(np.asarray(samples)).shape[1]
    norm = normalizer(tables.pilot_bins)
    result = RxResult(saturated=saturated_pairs(samples, configs[0].ant_mask))
    prepared = {}
    framer = FramerState()
    previous = None
    segments = [(0, configs[0].ant_mask)]
    origins = list(origins)
    result.origins = origins

    while True:
        config = configs[min(len(result.packets), len(configs) - 1)]

        # Switch the mask at the second pair after the resume pair
        # The detector's first windows after a re-arm still hold samples taken under the last packet's mask.
        if config.ant_mask != segments[-1][1]:
            segments.append((2 * (search // 2 + MASK_SWITCH_PAIRS), config.ant_mask))
        key = (tuple(segments), repr(config.detect))
        if key not in prepared:
            prepared[key] = prepare(samples, tables, config, segments)
        masked, metrics = prepared[key]

        # Acquire the next packet
        events, packet, first, decision_cycle = acquire(masked, tables, config, metrics, search, origins=origins)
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

        # Hold the previous packet's windows that were due in the cycle after this decision
        framer.decision_cycles.add(decision_cycle)
        if previous is not None and framer.last_issue is not None and framer.last_issue > decision_cycle:
            _rerun_previous(result, previous, decision_cycle, norm, framer)

        # Run it and re-arm once its last sample has entered
        state = framer.copy()
        beats_from = len(result.beats)
        _run_packet(masked, tables, config, norm, packet, first, decision_cycle, framer)
        result.beats.extend(packet.beats)

        # Keep the landed corrections, which turn the samples up to the next origin
        origins[-1] = (first, packet.incr, tuple(packet.changes))
        previous = (len(result.packets) - 1, masked, tables, config, first, decision_cycle, state, beats_from)
        packet.end, packet.rearm = packet_end(packet, config, decision_cycle)
        if packet.end > count:
            break
        result.events.append(("pkt_end", packet.end))
        search = 2 * (packet.rearm - INPUT_LATENCY)

    # Follow the detector's events with the sequencer and the gain strobes
    result.gain = strobes.follow(result, configs, smp_cycle)
    return _deliver(result, ready, enable)


def _rerun_previous(result, previous, decision_cycle, norm, framer):
    """Issue the previous packet's windows again with a later packet's decision holding them.

    The hold delays issues only, so the packet's end and re-arm must stay
    as they were.
    """
    number, masked, tables, config, first, own_decision, state, beats_from = previous
    old = result.packets[number]
    packet = PacketResult(trigger=old.trigger, fall=old.fall, angle=old.angle, incr=old.incr,
                          decision=old.decision, decided=old.decided)
    state.decision_cycles.add(decision_cycle)
    _run_packet(masked, tables, config, norm, packet, first, own_decision, state)
    packet.end, packet.rearm = packet_end(packet, config, own_decision)
    if (packet.end, packet.rearm) != (old.end, old.rearm):
        raise AssertionError(f"a decision in cycle {decision_cycle} moved the previous packet's end")
    result.packets[number] = packet
    result.beats[beats_from:beats_from + len(old.beats)] = packet.beats
    framer.last_issue = state.last_issue
    framer.last_period = state.last_period
    framer.slip_cycles = state.slip_cycles
    framer.cut_cycles = state.cut_cycles


def _low_cycles(pattern):
    """Cycles in which a per-cycle pattern, a sequence or a dict, is low."""
    if pattern is None:
        return []
    items = pattern.items() if isinstance(pattern, dict) else enumerate(pattern)
    return [cycle for cycle, level in items if not level]


def cut_ends(packets):
    """Cut strobes as (cycle, packet number, data symbols issued), and the cycles that end them.

    The top level holds the symbol buffer's enable low in the cycle after the
    beat that ends the last data symbol issued, or reports the lost early-end
    mark with the strobe when the packet issued no data window.
    """
    cuts = []
    ends = []
    lost = []
    for number, packet in enumerate(packets):
        if packet.cut is None:
            continue
        cycle, symbols = packet.cut
        cuts.append((cycle + 1, number, symbols))
        if symbols:
            ends.append(packet.beats[out_buffer.SYMBOL * symbols - 1]["cycle"] + 1)
        else:
            lost.append(cycle + 1)
    return cuts, ends, lost


def _deliver(result, ready=None, enable=None):
    """Pass the beats through the symbol buffer under the ready and enable patterns and the cut packets' ends."""
    result.cuts, ends, cut_lost = cut_ends(result.packets)
    if not result.beats:
        result.early_end_lost = cut_lost
        return result
    arrivals = {beat["cycle"]: beat for beat in result.beats}
    stalled = _low_cycles(ready)
    disabled = _low_cycles(enable) + ends
    cycles = max([max(arrivals)] + stalled + disabled) + 2 * out_buffer.DEPTH + 8
    transfers, drops, lost = out_buffer.run(arrivals, cycles, ready=dict.fromkeys(stalled, False),
                                            enable=dict.fromkeys(disabled, False))
    result.stream = [(cycle, dict(beat, early_end=early_end)) for cycle, beat, early_end in transfers]
    result.drops = drops
    result.early_end_lost = sorted(lost + cut_lost)
    return result


def packet_end(packet, config, decision_cycle):
    """Re-arm index R and the cycle of ``rearm``.

    The sequencer steps a bound from dec_start_sidx + backoff + 512 one period
    at a time, num_data + 1 times, each step in a cycle in which the input has
    passed the bound, and re-arms in the cycle after the final bound R is
    passed. Every accepted slip is acknowledged before the input reaches the
    window it moves, so R counts all of them.
    """
    def passed(bound):
        return smp_cycle(bound - 1) + 1

    return framing.packet_end(packet.decision.start, config.timing.backoff, config.num_data, config.period,
                              packet_slip_total(packet), decision_cycle, passed)


def packet_slip_total(packet):
    return framing.slip_offset([(target, late) for _, late, target in packet.slips])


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
    pending = {}
    moves = []
    changes = []
    ls1 = None
    complete = None
    released = None
    tracker = Tracker(settings=config.track, norm=norm, pilot_bins=tables.pilot_bins)
    tracker.settings.cp_long = config.cp_long
    tracker.settings.ant_mask = config.ant_mask
    config.chest.cp_long = config.cp_long
    config.eq.ant_mask = config.ant_mask

    # Accept a correction or slip measured on a window when it lands inside the packet
    def land(measured, delta, cycle):
        landing = landing_window(measured)
        accepted = derotate.lands_inside(landing, config.num_data)
        packet.corrections.append(Correction(cycle=cycle, measured=measured, landing=landing, delta=delta,
                                             accepted=accepted))
        if accepted:
            pending[landing] = pending.get(landing, 0) + delta

    def slip(measured, late, cycle):
        target = framing.slip_target(measured)
        if framing.slip_accepted(target, config.num_data):
            moves.append((target, late))
            packet.slips.append((cycle, late, target))
            framer.slip_cycles.add(cycle)

    # Find the cycle in which the lead of the next window reaches the limit, if it does before its issue
    def cut_before(k, issue):
        first = packet.windows[-1].issue + 1 if packet.windows else decision_cycle + 1
        written = samples.shape[1] // 2

        def lead(cycle):
            held = decision.start + k * period
            for accepted, late, target in packet.slips:
                if target <= k and max(accepted, packet.windows[target - 1].issue) + 1 < cycle:
                    held += 1 if late else -1
            wr_next = min(cycle - INPUT_LATENCY - DEROTATE_LATENCY, written)
            return wr_next - (held >> 1)

        if not framing.overruns(lead(issue - 1)):
            return None
        return next(cycle + 1 for cycle in range(first, issue) if framing.overruns(lead(cycle)))

    # Drop the slips that a cut discards
    def cut(k, cycle):
        kept = [item for item in packet.slips if item[0] < cycle]
        for accepted, _, _ in packet.slips[len(kept):]:
            framer.slip_cycles.discard(accepted)
        packet.slips = kept
        packet.cut = (cycle, framing.cut_data(k))
        framer.cut_cycles.add(cycle)

    for k in range(count):
        # Move this window and the later ones by the slips that target it
        slipped = any(target == k for target, _ in moves)
        start = framing.window_start(decision.start, k, period, framing.slip_offset(moves, k))

        # Issue once the last pair is present, spaced from the previous window and not after a slip
        write_cycle = rot_cycle(framing.window_last_pair(start))
        issue = framing.earliest_issue(decision_cycle, write_cycle, framer.last_issue, framer.last_period,
                                       framer.held())
        if start + fft.FFT_N > samples.shape[1]:
            break
        cut_cycle = cut_before(k, issue)
        if cut_cycle is not None:
            cut(k, cut_cycle)
            break
        framer.last_issue = issue
        framer.last_period = period

        # Step the increment at the first sample of the landing window
        if k in pending:
            changes.append((start, pending.pop(k)))
        packet.changes = list(changes)

        # Derotate and transform the window of every antenna
        phase, version = _window_phase(first, packet.incr, changes, start)
        window = np.array([derotate.rotate(row[start:start + fft.FFT_N], phase) for row in samples])
        spectrum = fft.fft(window.real, window.imag, config.fft_shift)
        packet.exponent = spectrum.exponent
        packet.overflow.append(bool(spectrum.overflow.any()))
        kind = framing.KIND_NAMES[framing.window_kind(k)]
        tag = Window(kind=kind, index=framing.window_index(k), start=start, issue=issue, slip=slipped,
                     version=int(version[0]), last=framing.window_last(k, config.num_data))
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
            land(CHEST_WINDOW, packet.estimate.delta, cycle)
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
            land(k, track.correction, entries[-1] + TRACK_CORRECTION_LATENCY)
        if track.slip_late is not None:
            slip(k, track.slip_late, track.cycle)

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
