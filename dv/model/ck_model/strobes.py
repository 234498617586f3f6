"""Gain strobes and the sequencer's reaction to the detector."""

from dataclasses import dataclass, field

# Sequencer states, coded as the STATE register reads them
IDLE, SEARCH, ACQ, FINE, RUN = range(5)

# Cycles from a pair on smp_* to the detector's events for its samples
EVENT_LATENCY = 22

PAIR_KINDS = ("abandoned", "owed", "false_then_trigger")


class SequenceError(AssertionError):
    """Detector events that the sequencer's assertions refuse."""


def port_strobes(state, frozen, trigger, false_trigger):
    """agc_freeze and agc_release of one cycle, and the port level G after it.

    frozen is G in the cycle, trigger and false_trigger the detector's
    events that the sequencer sees in it.
    """
    freeze = state == SEARCH and trigger and not frozen
    release = ((state == ACQ and false_trigger and not trigger)
               or (frozen and state in (SEARCH, IDLE) and not (state == SEARCH and trigger)))
    return bool(freeze), bool(release), bool(frozen) != bool(freeze or release)


@dataclass
class Reaction:
    detect: bool = False
    false_trigger: bool = False
    state: int = None


def react(state, trigger, false_trigger, trigger_first):
    """Counts and next state that the detector's events of one cycle give in search or acquisition.

    trigger_first is bit 0 of trig_sidx clear. A pair that holds both events
    in the other order than its state allows raises SequenceError. A lone
    event that the state does not take is ignored.
    """
    both = trigger and false_trigger
    if state == SEARCH:
        if both and not trigger_first:
            raise SequenceError("false trigger ahead of the trigger in search")
        return Reaction(detect=bool(trigger), false_trigger=bool(both),
                        state=ACQ if trigger and not false_trigger else SEARCH)
    if state == ACQ:
        if both and trigger_first:
            raise SequenceError("trigger ahead of the false trigger in acquisition")

        # Follow the new trigger of a false-then-trigger pair
        return Reaction(detect=bool(both), false_trigger=bool(false_trigger),
                        state=SEARCH if false_trigger and not trigger else ACQ)
    return Reaction(state=state)


@dataclass
class GainTrace:
    """Port strobes and sequencer counts over a capture, with the cycles of the pairs that hold two events.

    pairs lists, by kind, the cycles of a trigger with its own false trigger
    in search (abandoned), of a trigger in search while a release is owed
    (owed), and of a false trigger followed by a new trigger in acquisition
    (false_then_trigger). error holds the first event that the sequencer's
    assertions refuse, after which nothing is followed.
    """
    freezes: list = field(default_factory=list)
    releases: list = field(default_factory=list)
    detections: int = 0
    false_triggers: int = 0
    sync_failures: int = 0
    pairs: dict = field(default_factory=lambda: {kind: [] for kind in PAIR_KINDS})
    error: str = None

    def strobes(self):
        return sorted([(cycle, "agc_freeze") for cycle in self.freezes]
                      + [(cycle, "agc_release") for cycle in self.releases])


def event_cycle(kind, sample, hold, smp_cycle):
    """Cycle in which the detector's trigger, false trigger or plateau fall of a sample reaches the sequencer.

    A plateau fall is placed at the sample that completes its run of hold samples.
    """
    if kind == "fall_valid":
        sample += max(1, hold) - 1
    return smp_cycle(sample) + EVENT_LATENCY


def _inputs(result, configs, smp_cycle):
    """Detector and sequencer inputs of the receiver's result, by cycle."""
    cycles = {}

    def mark(cycle, name, value=True):
        entry = cycles.setdefault(cycle, {})
        if name in entry:
            raise SequenceError(f"cycle {cycle}: two {name} events")
        entry[name] = value

    falls = 0
    for kind, sample in result.events:
        if kind in ("agc_freeze", "false_trig"):
            cycle = event_cycle(kind, sample, 1, smp_cycle)
            mark(cycle, kind)
            if kind == "agc_freeze":
                mark(cycle, "trigger_first", sample % 2 == 0)
        elif kind == "fall_valid":
            hold = configs[min(falls, len(configs) - 1)].detect.plateau_hold
            mark(event_cycle(kind, sample, hold, smp_cycle), kind)
            falls += 1

    ends = [sample for kind, sample in result.events if kind == "pkt_end"]
    decided = [packet for packet in result.packets if packet.decision.ok]
    for packet in result.packets:
        mark(packet.decided, "decision", packet.decision.ok)
    for packet, end in zip(decided, ends):
        if packet.end != end:
            raise SequenceError(f"packet end {end} does not belong to the packet ending at {packet.end}")
        mark(packet.rearm - 1, "run_end")
    return cycles


def follow(result, configs, smp_cycle, cut=None):
    """Step the sequencer and the gain strobes over a receiver result, one cycle at a time.

    The receiver is enabled from reset. configs are the committed sets in
    the order that the result takes them, smp_cycle gives the cycle in which
    a sample's pair is on smp_*. An event in a state that cannot take it
    ends the trace with its error, because a stimulus made up for another
    unit can break the sequencer's rules.

    cut, when given, is the cycle w + 1 in which the sequencer first sees
    ENABLE clear. Its events drive the strobes but are not counted, the
    sequencer is idle from the next cycle on, and later events are lost.
    """
    trace = GainTrace()
    try:
        _step(trace, _inputs(result, configs, smp_cycle), cut)
    except SequenceError as error:
        trace.error = str(error)
    return trace


def _step(trace, cycles, cut=None):
    state = SEARCH
    frozen = False
    end = max(cycles, default=0) + 2 if cut is None else cut + 2
    for cycle in range(end):
        now = cycles.get(cycle, {}) if cut is None or cycle <= cut else {}
        trigger = now.get("agc_freeze", False)
        false_trigger = now.get("false_trig", False)

        # Drive the strobes from the state and the events of the cycle
        freeze, release, frozen_next = port_strobes(state, frozen, trigger, false_trigger)
        if freeze:
            trace.freezes.append(cycle)
        if release:
            trace.releases.append(cycle)

        # Name the pairs that hold two events
        if state == SEARCH and trigger and frozen:
            trace.pairs["owed"].append(cycle)
        if state == SEARCH and trigger and false_trigger:
            trace.pairs["abandoned"].append(cycle)
        if state == ACQ and trigger and false_trigger:
            trace.pairs["false_then_trigger"].append(cycle)

        # Check that every event comes in a state that takes it
        if (trigger or false_trigger) and state not in (SEARCH, ACQ):
            raise SequenceError(f"cycle {cycle}: detector event in state {state}")
        if state == SEARCH and false_trigger and not trigger:
            raise SequenceError(f"cycle {cycle}: false trigger in search")
        if state == ACQ and trigger and not false_trigger:
            raise SequenceError(f"cycle {cycle}: trigger in acquisition")
        if "fall_valid" in now and (state != ACQ or false_trigger):
            raise SequenceError(f"cycle {cycle}: plateau fall in state {state}")
        if "decision" in now and state != FINE:
            raise SequenceError(f"cycle {cycle}: decision in state {state}")
        if "run_end" in now and state != RUN:
            raise SequenceError(f"cycle {cycle}: packet end in state {state}")

        # Take the events
        if cycle == cut:
            state = IDLE
        elif state in (SEARCH, ACQ):
            try:
                reaction = react(state, trigger, false_trigger, now.get("trigger_first", True))
            except SequenceError as error:
                raise SequenceError(f"cycle {cycle}: {error}") from None
            trace.detections += reaction.detect
            trace.false_triggers += reaction.false_trigger
            state = FINE if "fall_valid" in now else reaction.state
        elif state == FINE and "decision" in now:
            state = RUN if now["decision"] else SEARCH
            trace.sync_failures += not now["decision"]
        elif state == RUN and "run_end" in now:
            state = SEARCH

        # Hold the gain frozen from the trigger to the end of its packet
        frozen = frozen_next
        if state in (ACQ, FINE, RUN) and not frozen:
            raise SequenceError(f"cycle {cycle}: gain released in state {state}")
