"""Receiver enable and drain."""

from dataclasses import dataclass, field

import numpy as np

from . import derotate
from . import rx as receiver
from . import strobes as sequencer

DETECT_LATENCY = sequencer.EVENT_LATENCY
DRAIN_CYCLES = 1024
LOOKAHEAD_PAIRS = 4096


@dataclass
class Stretch:
    """Cycles of a write that clears ENABLE (w), of the write that sets it again (w'), and of the resume."""
    disable: int
    enable: int

    @property
    def drain_end(self):
        return self.disable + DRAIN_CYCLES

    @property
    def resume(self):
        """Cycle whose pair the detector searches first.

        The sequencer leaves idle two cycles later, in the cycle in which that
        pair reaches the detector.
        """
        return max(self.enable + 1, self.drain_end)

    @property
    def admit(self):
        """First cycle in which the symbol buffer takes beats again."""
        return max(self.enable + 1, self.drain_end + 1)


@dataclass
class EnableResult(receiver.RxResult):
    strobes: list = field(default_factory=list)
    stretches: list = field(default_factory=list)


def stretches(enable):
    """Runs of low ENABLE as stretches: low from w + 1 through w'."""
    low = sorted(receiver._low_cycles(enable))
    runs = []
    for cycle in low:
        if runs and cycle == runs[-1][1] + 1:
            runs[-1][1] = cycle
        else:
            runs.append([cycle, cycle])
    return [Stretch(disable=first - 1, enable=last) for first, last in runs]


def symbol_enable(runs):
    """Per-cycle enable of the symbol buffer: low while ENABLE is clear and through each drain."""
    return {cycle: False for run in runs for cycle in range(run.disable + 1, run.admit)}


def leave_cycle(kind, sample, hold):
    """Cycle in which a detector event leaves, counted in taken pairs from the capture's start.

    The detector's latency counts from the pair on smp_*, which the input stage
    presents two cycles after the antenna ports.
    """
    if kind == "acq_valid":
        return receiver.smp_cycle(sample) + derotate.ACQ_LATENCY
    return sequencer.event_cycle(kind, sample, hold, receiver.smp_cycle)


def stretch_gain(events, packets, configs, cut=None):
    """Gain trace and counted events of one enabled stretch, in clock cycles.

    events are (kind, sample, leave cycle) of the detector and the packet
    ends, packets the records left after the cut. A cut is the cycle w + 1
    in which the sequencer first sees ENABLE clear, and only the events that
    leave before it are counted.
    """
    ends = ({sample for kind, sample, _ in events if kind == "pkt_end"}
            & {packet.end for packet in packets if packet.end is not None})
    seen = receiver.RxResult(events=[(kind, sample) for kind, sample, _ in events
                                     if kind != "pkt_end" or sample in ends],
                             packets=packets)
    trace = sequencer.follow(seen, configs, receiver.smp_cycle, cut)

    # Count the detector events before the cut, then each sync failure and packet end
    counted = [(kind, sample) for kind, sample, cycle in events
               if kind not in ("sync_fail", "pkt_end") and (cut is None or cycle < cut)]
    for packet in packets:
        if not packet.decision.ok:
            counted.append(("sync_fail", packet.decision.start))
        elif packet.end in ends:
            counted.append(("pkt_end", packet.end))
    return trace, counted


def merge_gain(total, trace):
    """Add the trace of one stretch to the trace of the capture."""
    total.freezes.extend(trace.freezes)
    total.releases.extend(trace.releases)
    total.detections += trace.detections
    total.false_triggers += trace.false_triggers
    total.sync_failures += trace.sync_failures
    for kind, cycles in trace.pairs.items():
        total.pairs[kind].extend(cycles)
    total.error = total.error or trace.error
    return total


def taken_origins(part, history, shift, cut):
    """Acquisitions of a stretch that the derotator keeps across its disable, after the history before it.

    An acquisition is kept when its acq_valid leaves by the cut, and a
    correction of it when it lands at a pair presented by the cut, because
    the abort in the cycle after the cut drops whatever is pending. Cycles
    are clock cycles, shift pairs ahead of the taken pairs.
    """
    acquisitions = [sample for kind, sample in part.events if kind == "acq_valid"]
    found = part.origins[len(history):]
    if len(found) != len(acquisitions):
        raise AssertionError(f"{len(acquisitions)} acquisitions give {len(found)} origins")
    if cut is None:
        return history + found
    kept = []
    for acc_end, (first, incr, changes) in zip(acquisitions, found):
        if leave_cycle("acq_valid", acc_end, 0) + shift > cut:
            break
        landed = tuple((start, delta) for start, delta in changes if receiver.smp_cycle(start) + shift <= cut)
        kept.append((first, incr, landed))
    return history + kept


def cut_packet(packet, cut):
    """Keep what a disable seen in cycle cut leaves of a packet decided before it."""
    packet.windows = [window for window in packet.windows if window.issue <= cut]
    output = receiver.WINDOW_LATENCY + receiver.fft.LATENCY + receiver.fft.LANE_N
    packet.overflow = [flag for flag, window in zip(packet.overflow, packet.windows) if window.issue + output < cut]
    packet.beats = [beat for beat in packet.beats if beat["cycle"] < cut]
    if packet.rearm is not None and packet.rearm > cut:
        packet.end = packet.rearm = None
    return packet


def shift_packet(packet, cycles, samples):
    """Move a packet's cycles and sample numbers from taken pairs to clock cycles."""
    packet.trigger += samples
    packet.fall += samples
    packet.decided += cycles
    for window in packet.windows:
        window.issue += cycles
        window.start += samples
    for beat in packet.beats:
        beat["cycle"] += cycles
    if packet.end is not None:
        packet.end += samples
        packet.rearm += cycles
    return packet


def stretch_tables(tables, index):
    """Table set of enabled stretch index, from one set or a list of sets whose last entry stays."""
    if isinstance(tables, (list, tuple)):
        return tables[min(index, len(tables) - 1)]
    return tables


def receive(samples, tables, configs, ready=None, enable=None):
    """Receive a capture under an ENABLE pattern with the disable, drain and resume rules.

    tables is one table set, or a list with one set per enabled stretch,
    entry 0 from reset and entry i from the i-th resume on, because software
    can write the tables only while the receiver is disabled and drained.
    Pairs of cycles with ENABLE low are not taken. Each enabled stretch is
    received on the pairs taken so far, so the detector's windows span the
    stretches as the pairs enter it, and searches from the resume cycle.
    Events leaving after the cycle that sees ENABLE clear are lost. The
    derotator keeps its phase and increment across a disable, so each
    stretch turns the samples ahead of its first origin with the
    acquisitions kept before it.
    """
    samples = np.atleast_2d(np.asarray(samples))
    pairs = samples.shape[1] // 2
    runs = stretches(enable)
    hold = configs[0].detect.plateau_hold
    taken = np.ones(pairs, bool)
    for run in runs:
        taken[run.disable + 1:run.enable + 1] = False
    pair_of = np.cumsum(taken) - 1
    kept = samples[:, :2 * pairs].reshape(samples.shape[0], pairs, 2)[:, taken].reshape(samples.shape[0], -1)

    result = EnableResult(saturated=receiver.saturated_pairs(kept, configs[0].ant_mask), stretches=runs,
                          gain=sequencer.GainTrace())
    history = []
    begins = [0] + [run.resume for run in runs]
    ends = [run.disable for run in runs] + [pairs - 1]
    for index, (begin, end) in enumerate(zip(begins, ends)):
        if begin > min(end, pairs - 1):
            continue

        # Receive the pairs taken up to some way past the end of the stretch, searching from its resume pair
        # The transaction-level stages may read past the samples that a decision or a window needs, so
        # the stretch is received on the pairs that follow it too and cut at its end afterwards.
        last = min(int(pair_of[min(end, pairs - 1)]) + 1 + LOOKAHEAD_PAIRS, len(kept[0]) // 2)
        shift = begin - int(pair_of[begin])
        done = len([p for p in result.packets if p.decided is not None])
        part = receiver.receive_packets(kept[:, :2 * last], stretch_tables(tables, index),
                                        configs[min(done, len(configs) - 1):],
                                        search=2 * int(pair_of[begin]), origins=history)
        events = [(kind, sample + 2 * shift, leave_cycle(kind, sample, hold) + shift) for kind, sample in part.events]
        packets = [shift_packet(packet, shift, 2 * shift) for packet in part.packets]

        # Cut the stretch at the cycle that first sees ENABLE clear
        cut = end + 1 if index < len(runs) else None
        if cut is not None:
            packets = [cut_packet(packet, cut) for packet in packets if packet.decided < cut]
        trace, counted = stretch_gain(events, packets, configs[min(done, len(configs) - 1):], cut)
        merge_gain(result.gain, trace)
        result.events.extend(counted)
        history = taken_origins(part, history, shift, cut)
        result.packets.extend(packets)
        result.configs.extend(part.configs[:len(packets)])
        for packet in packets:
            result.beats.extend(packet.beats)

    result.strobes = result.gain.strobes()
    result.beats.sort(key=lambda beat: beat["cycle"])
    return receiver._deliver(result, ready, symbol_enable(runs))


def strobes(result, configs):
    """Gain strobes of a result received without a disable, as (cycle, name)."""
    return sequencer.follow(result, configs, receiver.smp_cycle).strobes()
