"""Cycle model of the framer and packet sequencer.

The reference model has no cycle-level stage for these two units, so their
control rules stay here. The slip distance is the reference model's.
"""

from dataclasses import dataclass, field

from ck_model.rx import LANDING_WINDOWS

SIDX_MOD = 1 << 16
PIDX_MOD = 1 << 15
PAIRS = 256
ISSUE_TO_FIRST = 4
ISSUE_TO_DONE = 260
SLIP_DISTANCE = LANDING_WINDOWS
WIN_MOD = 1 << 11

KIND_LS1 = 0
KIND_LS2 = 1
KIND_DATA = 2

IDLE, SEARCH, ACQ, FINE, RUN = range(5)
STATE_NAMES = ["idle", "search", "acquisition", "fine search", "run"]

STROBES = [
    "rearm",
    "agc_release",
    "seq_abort",
    "stat_detect",
    "stat_false_trig",
    "stat_sync_fail",
    "stat_packet",
]


def period(cp_long):
    return 640 if cp_long else 576


def signed(value, modulus):
    value %= modulus
    return value - modulus if value >= modulus // 2 else value


@dataclass
class Inputs:
    rst_n: int = 1
    enable: int = 1
    smp_valid: int = 0
    smp_pidx: int = 0
    rot_valid: int = 0
    rot_pidx: int = 0
    rot_ver: tuple = (0, 0)
    agc_freeze: int = 0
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


@dataclass
class Context:
    cp_long: int = 0
    num_data: int = 0
    ant_mask: int = 0
    timing_backoff: int = 0


@dataclass
class Record:
    active: bool = False
    start: int = 0
    count: int = 0
    left: int = 0
    slip: bool = False
    pending: tuple = None    # (window, late) of an accepted slip not yet applied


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
    length: int = PAIRS

    def tag(self):
        return (self.pkt, self.kind, self.index, self.last, self.slip, self.nco_ver)


@dataclass
class Result:
    windows: list = field(default_factory=list)
    pkt_done: list = field(default_factory=list)
    slip_ack: list = field(default_factory=list)
    strobes: dict = field(default_factory=lambda: {name: [] for name in STROBES})
    states: list = field(default_factory=list)
    cur_pkt: list = field(default_factory=list)
    issue_cycles: list = field(default_factory=list)
    levels: list = field(default_factory=list)


class Model:
    """Steps the documented rules one clock cycle at a time."""

    def __init__(self, version_of_pair):
        self.version_of_pair = version_of_pair
        self.reset()

    def reset(self):
        # Alignment buffer and framer
        self.wr_next = 0
        self.records = [Record(), Record()]
        self.head = 0
        self.present = False
        self.changed = False
        self.last_issue = None
        self.last_half = 0
        self.slip_ack = None
        # Sequencer
        self.state = IDLE
        self.fill_pkt = 0
        self.cur_pkt = 0
        self.slots = [Context(), Context()]
        self.in_next = 0
        self.bound = 0
        self.left = 0
        self.out = {name: 0 for name in STROBES}

    def run(self, stimulus):
        result = Result()
        last_state = None
        previous = stimulus[0]
        for cycle, inputs in enumerate(stimulus):
            if self.state != last_state:
                result.states.append((cycle, self.state))
                last_state = self.state
            result.cur_pkt.append(self.cur_pkt)
            result.levels.append(self.levels(previous))
            previous = inputs
            for name in STROBES:
                if self.out[name]:
                    result.strobes[name].append(cycle)
            if self.slip_ack is not None:
                result.slip_ack.append((cycle,) + self.slip_ack)
            if not inputs.rst_n:
                self.cut(cycle, result)
                self.reset()
                continue
            self.step(cycle, inputs, result)
        return result

    def levels(self, previous):
        """Arm and antenna mask, sampled before this cycle's inputs apply."""
        if self.state in (ACQ, FINE, RUN):
            mask = self.slots[self.cur_pkt].ant_mask
        else:
            mask = previous.ant_mask
        return int(self.state != IDLE) << 4 | mask

    @staticmethod
    def cut(cycle, result):
        """Drop what a reset in this cycle stops. The outputs of the cycle
        itself are sampled before the reset applies."""
        end = cycle + 1
        result.windows = [w for w in result.windows if w.first < end]
        for window in result.windows:
            window.length = min(window.length, end - window.first)
        result.pkt_done = [item for item in result.pkt_done if item[0] < end]

    def step(self, cycle, inputs, result):
        abort = self.out["seq_abort"]
        framer_next = self.framer_step(cycle, inputs, abort, result)
        self.sequencer_step(inputs)
        framer_next()

    # Framer rules
    def framer_step(self, cycle, inputs, abort, result):
        records = self.records
        head = records[self.head]
        spacing_ok = self.last_issue is None or cycle >= self.last_issue + self.last_half
        issue = (
            head.active and self.present and spacing_ok and not self.changed and not abort
        )
        issue_last = issue and head.left == 0
        dec_pkt = self.cur_pkt
        dec_take = (
            inputs.dec_valid and inputs.dec_ok and not abort and not records[dec_pkt].active
        )
        target = (inputs.slip_win + SLIP_DISTANCE) % WIN_MOD
        slip_take = bool(
            inputs.slip_valid
            and not abort
            and records[inputs.slip_pkt].active
            and target <= self.slots[inputs.slip_pkt].num_data + 1
        )
        if slip_take:
            record = records[inputs.slip_pkt]
            issuing = issue and self.head == inputs.slip_pkt
            assert record.pending is None and (target > record.count or target == record.count and not issuing), (
                f"cycle {cycle}: slip for window {target} with {record.count} issued")
        due = [record.active and record.pending is not None and record.pending[0] == record.count
               for record in records]
        assert not (issue and due[self.head]), f"cycle {cycle}: window issued before its slip"
        slots = [Context(**vars(slot)) for slot in self.slots]

        if issue:
            start = head.start
            kind = min(head.count, KIND_DATA)
            window = Window(
                first=cycle + ISSUE_TO_FIRST,
                start=start,
                pkt=self.head,
                kind=kind,
                index=head.count - 2 if kind == KIND_DATA else 0,
                last=int(head.left == 0),
                slip=int(head.slip),
                nco_ver=self.version_of_pair(start >> 1)[start & 1],
            )
            result.windows.append(window)
            result.issue_cycles.append(cycle)
            if window.last:
                result.pkt_done.append((cycle + ISSUE_TO_DONE, self.head))

        # Presence of the head window's last pair, seen in the next cycle
        last_pair = ((head.start + 511) % SIDX_MOD) >> 1
        present = signed(self.wr_next - last_pair, PIDX_MOD) > 0
        changed = bool((inputs.dec_valid and inputs.dec_ok) or slip_take or any(due))
        wr_next = (inputs.rot_pidx + 1) % PIDX_MOD if inputs.rot_valid else self.wr_next
        head_index = self.head

        def commit():
            for p, record in enumerate(records):
                slip_hit = slip_take and inputs.slip_pkt == p
                if abort:
                    record.active = False
                    record.slip = False
                    record.pending = None
                    continue
                if dec_take and dec_pkt == p:
                    record.active = True
                    record.start = inputs.dec_start
                    record.count = 0
                    record.left = slots[p].num_data + 1
                    record.slip = False
                    record.pending = None
                    continue
                if issue and head_index == p:
                    record.active = record.left != 0
                    record.start = (record.start + period(slots[p].cp_long)) % SIDX_MOD
                    record.count += 1
                    record.left -= 1
                    record.slip = False
                elif due[p]:
                    record.start = (record.start + (1 if record.pending[1] else -1)) % SIDX_MOD
                    record.slip = True
                    record.pending = None
                if slip_hit:
                    record.pending = (target, bool(inputs.slip_late))
            if issue_last:
                self.head ^= 1
            elif dec_take and not records[head_index].active:
                self.head = dec_pkt
            if issue:
                self.last_issue = cycle
                self.last_half = period(slots[head_index].cp_long) // 2
            self.present = present
            self.changed = changed
            self.wr_next = wr_next
            self.slip_ack = (inputs.slip_pkt, inputs.slip_late, target) if slip_take else None

        return commit

    # Sequencer rules
    def sequencer_step(self, inputs):
        state = self.state
        enable = inputs.enable
        passed = signed(self.in_next - self.bound, SIDX_MOD) >= 0
        freeze_seen = enable and state == SEARCH and inputs.agc_freeze
        false_seen = enable and state == ACQ and inputs.false_trig
        dec_pass = enable and state == FINE and inputs.dec_valid and inputs.dec_ok
        dec_fail = enable and state == FINE and inputs.dec_valid and not inputs.dec_ok
        run_step = enable and state == RUN and passed
        run_end = run_step and self.left == 0
        slip_seen = (
            enable
            and state == RUN
            and self.slip_ack is not None
            and self.slip_ack[0] == self.cur_pkt
        )
        slip_delta = (1 if self.slip_ack[1] else -1) if slip_seen else 0
        disable_seen = not enable and state != IDLE
        disable_release = disable_seen and (
            state in (FINE, RUN)
            or (state == ACQ and not inputs.false_trig)
            or (state == SEARCH and inputs.agc_freeze)
        )
        cur_period = period(self.slots[self.cur_pkt].cp_long)

        # Next state
        if not enable:
            next_state = IDLE
        elif state == IDLE:
            next_state = SEARCH
        elif state == SEARCH:
            next_state = ACQ if inputs.agc_freeze else SEARCH
        elif state == ACQ:
            next_state = SEARCH if inputs.false_trig else FINE if inputs.fall_valid else ACQ
        elif state == FINE:
            next_state = (RUN if inputs.dec_ok else SEARCH) if inputs.dec_valid else FINE
        else:
            next_state = SEARCH if run_end else RUN

        # Contexts and packet bits
        if freeze_seen:
            self.slots[self.fill_pkt] = Context(inputs.cp_long, inputs.num_data, inputs.ant_mask)
            new_cur = self.fill_pkt
        else:
            new_cur = self.cur_pkt
        if dec_pass:
            self.fill_pkt = 1 - self.cur_pkt

        # Packet end bound
        if dec_pass:
            self.bound = (inputs.dec_start + 512 + self.slots[self.cur_pkt].timing_backoff) % SIDX_MOD
            self.left = self.slots[self.cur_pkt].num_data + 1
        elif run_step and not run_end:
            self.bound = (self.bound + cur_period + slip_delta) % SIDX_MOD
            self.left -= 1
        elif slip_seen:
            self.bound = (self.bound + slip_delta) % SIDX_MOD
        if inputs.smp_valid:
            self.in_next = (2 * (inputs.smp_pidx + 1)) % SIDX_MOD

        self.out = {
            "rearm": int(bool(dec_fail or run_end)),
            "agc_release": int(bool(dec_fail or run_end or disable_release)),
            "seq_abort": int(bool(disable_seen)),
            "stat_detect": int(bool(freeze_seen)),
            "stat_false_trig": int(bool(false_seen)),
            "stat_sync_fail": int(bool(dec_fail)),
            "stat_packet": int(bool(run_end)),
        }
        self.state = next_state
        self.cur_pkt = new_cur


def expected_pair(start, i, antenna):
    """Window cycle i of a window starting at sample start: two samples."""
    return [((start + 2 * i + e) % SIDX_MOD, antenna) for e in (0, 1)]
