"""Framer and packet sequencer."""

from dataclasses import dataclass, field

from . import strobes as gain
from .strobes import ACQ, FINE, IDLE, RUN, SEARCH

SIDX_W = 16
PIDX_W = 15
WIN_W = 11
SIDX_MOD = 1 << SIDX_W
PIDX_MOD = 1 << PIDX_W
WIN_MOD = 1 << WIN_W
FFT_N = 512
WINDOW_PAIRS = 256
ISSUE_TO_FIRST = 4
ISSUE_TO_DONE = 260
ISSUE_AFTER_WRITE = 2
ISSUE_AFTER_DECISION = 2
SLIP_DISTANCE = 6
OVERRUN_LEAD = 1021

KIND_LS1 = 0
KIND_LS2 = 1
KIND_DATA = 2
KIND_NAMES = ("ls1", "ls2", "data")

STATE_NAMES = ["idle", "search", "acquisition", "fine search", "run"]

STROBES = [
    "rearm",
    "seq_abort",
    "stat_detect",
    "stat_false_trig",
    "stat_sync_fail",
]
GAIN_STROBES = ["agc_freeze", "agc_release"]


# Rules shared with the transaction-level receiver

def period(cp_long):
    return 640 if cp_long else 576


def signed(value, width):
    """Wrapping value taken as a signed number of the given width."""
    half = 1 << (width - 1)
    return (value + half) % (1 << width) - half


def slip_target(measured):
    """Window that a slip measured on a window moves first."""
    return (measured + SLIP_DISTANCE) % WIN_MOD


def slip_accepted(target, num_data):
    """A slip is kept only when its window lies inside the packet."""
    return target <= num_data + 1


def slip_offset(slips, k=None):
    """Samples that the accepted slips (target, late) move window k by, or all of them."""
    return sum(1 if late else -1 for target, late in slips if k is None or target <= k)


def window_start(dec_start, k, packet_period, offset=0):
    """First sample of window k, not wrapped."""
    return dec_start + k * packet_period + offset


def window_last_pair(start):
    return (start + FFT_N - 1) >> 1


def window_kind(k):
    return min(k, KIND_DATA)


def window_index(k):
    return k - 2 if k >= 2 else 0


def window_last(k, num_data):
    return k == num_data + 1


def lead(wr_next, held_start):
    """Pairs by which the write side is ahead of the first pair of a record's next window."""
    return signed(wr_next - (held_start >> 1), PIDX_W)


def overruns(lead_before):
    """A record overruns when its lead in the cycle before reached the limit."""
    return lead_before >= OVERRUN_LEAD


def cut_data(issued):
    """Data windows among the windows a cut packet issued."""
    return max(0, issued - 2)


def spacing_met(cycle, last_issue, last_period):
    """A window leaves at least half a period of the previous window's packet after it."""
    return last_issue is None or cycle >= last_issue + last_period // 2


def earliest_issue(decision_cycle, write_cycle, last_issue, last_period, held=()):
    """Issue cycle of a window once its samples are known.

    write_cycle is the cycle in which the window's last pair was written,
    held the cycles that carried an accepted slip or a decision. The record
    is active from the cycle after the decision.
    """
    issue = max(decision_cycle + ISSUE_AFTER_DECISION, write_cycle + ISSUE_AFTER_WRITE)
    if last_issue is not None:
        issue = max(issue, last_issue + last_period // 2)
    while issue - 1 in held:
        issue += 1
    return issue


def rearm_base(dec_start, backoff):
    return dec_start + backoff + FFT_N


def bound_passed(next_sample, bound):
    """The input has passed a bound when the sample after its latest pair is not before it."""
    return signed(next_sample - bound, SIDX_W) >= 0


def packet_end(dec_start, backoff, num_data, packet_period, slip_total, decision_cycle, passed_cycle):
    """Re-arm index R and the cycle of rearm.

    passed_cycle(bound) is the first cycle in which the input has passed a
    bound. The bound steps one period at a time, num_data + 1 times, at most
    one step a cycle, and the final bound R strobes rearm one cycle after it
    is passed.
    """
    base = rearm_base(dec_start, backoff)
    cycle = decision_cycle
    for j in range(num_data + 1):
        cycle = max(cycle + 1, passed_cycle(base + j * packet_period))
    end = base + (num_data + 1) * packet_period + slip_total
    final = max(cycle + 1, passed_cycle(end))
    return end, final + 1


# Cycle-level stage

@dataclass
class Inputs:
    """Block inputs of one cycle."""
    rst_n: int = 1
    enable: int = 1
    smp_valid: int = 0
    smp_pidx: int = 0
    rot_valid: int = 0
    rot_pidx: int = 0
    rot_ver: tuple = (0, 0)
    agc_freeze: int = 0
    trig_sidx: int = 0
    false_trig: int = 0
    fall_valid: int = 0
    dec_valid: int = 0
    dec_ok: int = 0
    dec_start: int = 0
    slip_valid: int = 0
    slip_pkt: int = 0
    slip_late: int = 0
    slip_win: int = 0
    cp_long: int = 0
    num_data: int = 0
    ant_mask: int = 0
    backoff: int = 0


@dataclass
class Context:
    cp_long: int = 0
    num_data: int = 0
    ant_mask: int = 0
    backoff: int = 0


@dataclass
class Record:
    """Packet record: LS1 start, windows issued, accepted slips (target, late) and the overrun check.

    held is the start that the overrun check reads, which follows the issues
    and takes each slip's sample at the end of the cycle after the later of
    its acceptance and the issue of the window before its target. moves holds
    the slips still to be taken as [target, delta, cycle], the cycle once
    known. full records that the lead reached the limit in a cycle without an
    issue of this packet.
    """
    active: bool = False
    start: int = 0
    count: int = 0
    slips: list = field(default_factory=list)
    held: int = 0
    moves: list = field(default_factory=list)
    full: bool = False

    def next_start(self, packet_period):
        offset = slip_offset(self.slips, self.count)
        return window_start(self.start, self.count, packet_period, offset) % SIDX_MOD

    def slipped(self):
        return any(target == self.count for target, _ in self.slips)


@dataclass
class Window:
    first: int
    start: int
    pkt: int
    kind: int
    index: int
    last: int
    slip: int
    nco_ver: int
    length: int = WINDOW_PAIRS

    def tag(self):
        return (self.pkt, self.kind, self.index, self.last, self.slip, self.nco_ver)


@dataclass
class Result:
    windows: list = field(default_factory=list)
    pkt_done: list = field(default_factory=list)
    cuts: list = field(default_factory=list)
    slip_ack: list = field(default_factory=list)
    strobes: dict = field(default_factory=lambda: {name: [] for name in STROBES + GAIN_STROBES})
    states: list = field(default_factory=list)
    cur_pkt: list = field(default_factory=list)
    issue_cycles: list = field(default_factory=list)
    levels: list = field(default_factory=list)


class ContractError(AssertionError):
    """The stimulus breaks a rule that the framer's assertions check."""


class Framer:
    """Alignment buffer progress and the framer's records, one cycle a step."""

    def __init__(self, version_of_pair):
        self.version_of_pair = version_of_pair
        self.reset()

    def reset(self):
        self.wr_next = 0
        self.wr_previous = 0
        self.records = [Record(), Record()]
        self.head = 0
        self.last_issue = None
        self.last_period = 0
        self.held = False
        self.slip_ack = None

    def step(self, cycle, inputs, cur_pkt, slots, abort, result):
        """Evaluate one cycle and return the commit of its state."""
        records = self.records
        head = records[self.head]
        head_period = period(slots[self.head].cp_long)
        start = head.next_start(head_period)

        # Cut every packet whose lead reached the limit in the cycle before
        cut = [bool(record.active and record.full and not abort) for record in records]

        # Issue rule
        present = signed(self.wr_previous - window_last_pair(start) % PIDX_MOD, PIDX_W) > 0
        issue = (head.active and present and spacing_met(cycle, self.last_issue, self.last_period)
                 and not self.held and not abort and not cut[self.head])
        issue_last = issue and window_last(head.count, slots[self.head].num_data)

        # Decision and slip acceptance
        dec_take = inputs.dec_valid and inputs.dec_ok and not abort and not records[cur_pkt].active
        if dec_take and overruns(lead(self.wr_next, inputs.dec_start % SIDX_MOD)):
            raise ContractError(f"cycle {cycle}: decision with its LS1 window "
                                f"{lead(self.wr_next, inputs.dec_start % SIDX_MOD)} pairs behind the write side")
        target = slip_target(inputs.slip_win)
        slip_record = records[inputs.slip_pkt]
        slip_take = bool(inputs.slip_valid and not abort and slip_record.active and not cut[inputs.slip_pkt]
                         and slip_accepted(target, slots[inputs.slip_pkt].num_data))
        if slip_take:
            issuing = issue and self.head == inputs.slip_pkt
            if target < slip_record.count or target == slip_record.count and issuing:
                raise ContractError(f"cycle {cycle}: slip for window {target} with "
                                    f"{slip_record.count + issuing} issued")
            if any(waiting >= slip_record.count + issuing for waiting, _ in slip_record.slips):
                raise ContractError(f"cycle {cycle}: second slip while one waits")

        if issue:
            kind = window_kind(head.count)
            window = Window(
                first=cycle + ISSUE_TO_FIRST,
                start=start,
                pkt=self.head,
                kind=kind,
                index=window_index(head.count),
                last=int(issue_last),
                slip=int(head.slipped()),
                nco_ver=self.version_of_pair(start >> 1)[start & 1],
            )
            result.windows.append(window)
            result.issue_cycles.append(cycle)
            if window.last:
                result.pkt_done.append((cycle + ISSUE_TO_DONE, self.head))

        head_index = self.head
        for p, record in enumerate(records):
            if cut[p]:
                result.cuts.append((cycle + 1, p, cut_data(record.count)))

        # Note a lead at the limit in a cycle without an issue of the packet
        full = [record.active and not (issue and head_index == p) and overruns(lead(self.wr_next, record.held))
                for p, record in enumerate(records)]

        def commit():
            for p, record in enumerate(records):
                if abort or cut[p]:
                    records[p] = Record()
                    continue
                if dec_take and cur_pkt == p:
                    start = inputs.dec_start % SIDX_MOD
                    records[p] = Record(active=True, start=start, held=start)
                    continue
                record.full = full[p]
                issued = issue and head_index == p
                if issued:
                    record.count += 1
                    record.active = not issue_last
                    record.held = (record.held + period(slots[p].cp_long)) % SIDX_MOD
                move_held(record, cycle, issued)
                if slip_take and inputs.slip_pkt == p:
                    record.slips.append((target, bool(inputs.slip_late)))
                    record.moves.append([target, 1 if inputs.slip_late else -1,
                                         cycle + 1 if record.count >= target else None])
            if issue_last or cut[head_index]:
                self.head ^= 1
            elif dec_take and not records[head_index].active:
                self.head = cur_pkt
            if issue:
                self.last_issue = cycle
                self.last_period = head_period
            self.held = bool((inputs.dec_valid and inputs.dec_ok) or slip_take or any(cut))
            self.wr_previous = self.wr_next
            if inputs.rot_valid:
                self.wr_next = (inputs.rot_pidx + 1) % PIDX_MOD
            self.slip_ack = (inputs.slip_pkt, inputs.slip_late, target) if slip_take else None

        return commit


def move_held(record, cycle, issued):
    """Take each waiting slip into the held start at the end of its cycle."""
    for move in list(record.moves):
        target, delta, when = move
        if when is None and issued and record.count == target:
            move[2] = cycle + 1
        elif when == cycle:
            record.held = (record.held + delta) % SIDX_MOD
            record.moves.remove(move)


class Sequencer:
    """Packet sequencer states, contexts, re-arm bound and strobes, one cycle a step."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.state = IDLE
        self.fill_pkt = 0
        self.cur_pkt = 0
        self.slots = [Context(), Context()]
        self.next_sample = 0
        self.bound = 0
        self.steps_left = 0
        self.frozen = False
        self.out = {name: 0 for name in STROBES}

    def levels(self, previous):
        """Arm and antenna mask as the harness samples them."""
        if self.state in (ACQ, FINE, RUN):
            mask = self.slots[self.cur_pkt].ant_mask
        else:
            mask = previous.ant_mask
        return int(self.state != IDLE) << 4 | mask

    def gain(self, inputs):
        """agc_freeze and agc_release of this cycle."""
        return gain.port_strobes(self.state, self.frozen, inputs.agc_freeze, inputs.false_trig)[:2]

    def step(self, inputs, slip_ack):
        state = self.state
        enable = inputs.enable
        passed = bound_passed(self.next_sample, self.bound)

        # Events of this cycle
        detector = gain.Reaction(state=state)
        if enable:
            try:
                detector = gain.react(state, inputs.agc_freeze, inputs.false_trig, not inputs.trig_sidx & 1)
            except gain.SequenceError as error:
                raise ContractError(str(error)) from None
        freeze_seen = detector.detect
        false_seen = detector.false_trigger
        dec_pass = enable and state == FINE and inputs.dec_valid and inputs.dec_ok
        dec_fail = enable and state == FINE and inputs.dec_valid and not inputs.dec_ok
        run_step = enable and state == RUN and passed
        run_end = run_step and self.steps_left == 0
        slip_seen = enable and state == RUN and slip_ack is not None and slip_ack[0] == self.cur_pkt
        slip_delta = (1 if slip_ack[1] else -1) if slip_seen else 0
        disable_seen = not enable and state != IDLE
        cur_period = period(self.slots[self.cur_pkt].cp_long)

        # Next state
        if not enable:
            next_state = IDLE
        elif state == IDLE:
            next_state = SEARCH
        elif state == ACQ and inputs.fall_valid and not inputs.false_trig:
            next_state = FINE
        elif state in (SEARCH, ACQ):
            next_state = detector.state
        elif state == FINE:
            next_state = (RUN if inputs.dec_ok else SEARCH) if inputs.dec_valid else FINE
        else:
            next_state = SEARCH if run_end else RUN

        # Load the context and pick the packet bit
        new_cur = self.cur_pkt
        if freeze_seen:
            self.slots[self.fill_pkt] = Context(inputs.cp_long, inputs.num_data, inputs.ant_mask,
                                                inputs.backoff)
            new_cur = self.fill_pkt
        if dec_pass:
            self.fill_pkt = 1 - self.cur_pkt

        # Step the packet end bound
        if dec_pass:
            context = self.slots[self.cur_pkt]
            self.bound = rearm_base(inputs.dec_start, context.backoff) % SIDX_MOD
            self.steps_left = context.num_data + 1
        elif run_step and not run_end:
            self.bound = (self.bound + cur_period + slip_delta) % SIDX_MOD
            self.steps_left -= 1
        elif slip_seen:
            self.bound = (self.bound + slip_delta) % SIDX_MOD
        if inputs.smp_valid:
            self.next_sample = (2 * (inputs.smp_pidx + 1)) % SIDX_MOD

        self.out = {
            "rearm": int(bool(dec_fail or run_end)),
            "seq_abort": int(bool(disable_seen)),
            "stat_detect": int(bool(freeze_seen)),
            "stat_false_trig": int(bool(false_seen)),
            "stat_sync_fail": int(bool(dec_fail)),
        }
        self.frozen = gain.port_strobes(state, self.frozen, inputs.agc_freeze, inputs.false_trig)[2]
        self.state = next_state
        self.cur_pkt = new_cur


class Model:
    """Alignment buffer, framer and sequencer wired as at the top level."""

    def __init__(self, version_of_pair):
        self.framer = Framer(version_of_pair)
        self.sequencer = Sequencer()

    def reset(self):
        self.framer.reset()
        self.sequencer.reset()

    def run(self, stimulus):
        result = Result()
        last_state = None
        previous = stimulus[0]
        sequencer = self.sequencer
        for cycle, inputs in enumerate(stimulus):
            # Record the outputs of this cycle
            if sequencer.state != last_state:
                result.states.append((cycle, sequencer.state))
                last_state = sequencer.state
            result.cur_pkt.append(sequencer.cur_pkt)
            result.levels.append(sequencer.levels(previous))
            previous = inputs
            for name, level in sequencer.out.items():
                if level:
                    result.strobes[name].append(cycle)
            if self.framer.slip_ack is not None:
                result.slip_ack.append((cycle,) + self.framer.slip_ack)

            if not inputs.rst_n:
                cut(cycle, result)
                self.reset()
                continue

            # Drive the gain strobes from this cycle's state and detector events
            for name, level in zip(GAIN_STROBES, sequencer.gain(inputs)):
                if level:
                    result.strobes[name].append(cycle)

            # Evaluate both units on this cycle's outputs, then commit
            slots = [Context(**vars(slot)) for slot in sequencer.slots]
            commit = self.framer.step(cycle, inputs, sequencer.cur_pkt, slots, sequencer.out["seq_abort"],
                                      result)
            sequencer.step(inputs, self.framer.slip_ack)
            commit()
        return result


def cut(cycle, result):
    """Drop what a reset in this cycle stops; the outputs of the cycle itself stand."""
    end = cycle + 1
    result.windows = [w for w in result.windows if w.first < end]
    for window in result.windows:
        window.length = min(window.length, end - window.first)
    result.pkt_done = [item for item in result.pkt_done if item[0] < end]


def expected_pair(start, i, antenna):
    """Samples of window cycle i for a window starting at sample start."""
    return [((start + 2 * i + e) % SIDX_MOD, antenna) for e in (0, 1)]
