"""Cycle model of the symbol buffer, written from its arithmetic specification."""

from dataclasses import dataclass, field

SYMBOL_BEATS = 192
DEPTH = 2 * SYMBOL_BEATS
QUEUE_DEPTH = 2


@dataclass
class Beat:
    data: int
    pkt_first: bool
    pkt_last: bool
    last: bool = False
    early_end: bool = False
    presented: bool = False

    def user(self):
        return int(self.pkt_first) | (int(self.pkt_last) << 1) | (int(self.early_end) << 2)


@dataclass
class Cycle:
    """Inputs of one cycle."""

    rst_n: bool = True
    enable: bool = True
    tready: bool = True
    beat_valid: bool = False
    data: int = 0
    last: bool = False
    pkt_first: bool = False
    pkt_last: bool = False
    pkt: int = 0


@dataclass
class Outputs:
    """Expected port values of one cycle; transfer is (data, last, user) or None."""

    tvalid: bool
    head: tuple | None
    transfer: tuple | None
    drop: bool
    early_end_lost: bool


@dataclass
class OutBufferModel:
    visible: list = field(default_factory=list)
    partial: list = field(default_factory=list)
    in_flight: Beat | None = None
    queue: list = field(default_factory=list)
    packet_open: bool = False
    packet_committed: bool = False
    newest: Beat | None = None
    drop_next: bool = False
    lost_next: bool = False
    drops: int = 0
    marks: int = 0
    lost: int = 0

    def reset(self):
        self.visible = []
        self.partial = []
        self.in_flight = None
        self.queue = []
        self.packet_open = False
        self.packet_committed = False
        self.newest = None
        self.drop_next = False
        self.lost_next = False

    def held(self):
        return len(self.visible) + len(self.partial)

    def step(self, cycle):
        """Advance one cycle and return the outputs seen during it."""
        tvalid = bool(self.queue)
        head = (self.queue[0].data, self.queue[0].last, self.queue[0].user()) if tvalid else None
        outputs = Outputs(tvalid, head, None, self.drop_next, self.lost_next)
        self.drop_next = False
        self.lost_next = False
        if not cycle.rst_n:
            self.reset()
            return outputs

        # The head is presented while tvalid is high
        if self.queue:
            self.queue[0].presented = True
        pop = bool(self.queue) and cycle.tready
        in_flight = int(self.in_flight is not None)
        fetch = bool(self.visible) and len(self.queue) + in_flight - int(pop) < QUEUE_DEPTH

        # Admission, against the occupancy at the start of the cycle
        beat_here = cycle.beat_valid and cycle.enable
        starts = beat_here and not self.packet_open and cycle.pkt_first
        packet_beat = (beat_here and self.packet_open) or starts
        full = self.held() == DEPTH
        drop = packet_beat and full
        accept = packet_beat and not full
        end_early = drop or (not cycle.enable and self.packet_open)

        if end_early:
            owns = self.packet_open and self.packet_committed
            if owns and self.newest is not None and not self.newest.presented:
                self.newest.early_end = True
                self.marks += 1
            else:
                self.lost_next = True
                self.lost += 1
            self.drop_next = drop
            self.drops += int(drop)
            self.partial = []
            self.packet_open = False
            self.packet_committed = False

        fetched = self.visible.pop(0) if fetch else None

        if accept:
            if starts:
                self.packet_open = True
                self.packet_committed = False
            beat = Beat(cycle.data, cycle.pkt_first, cycle.pkt_last)
            self.partial.append(beat)
            if len(self.partial) == SYMBOL_BEATS:
                beat.last = True
                self.visible.extend(self.partial)
                self.newest = beat
                self.partial = []
                self.packet_committed = True
            if cycle.pkt_last:
                self.packet_open = False
                self.packet_committed = False

        # Move the output queue
        if pop:
            head = self.queue.pop(0)
            outputs.transfer = (head.data, head.last, head.user())
        if self.in_flight is not None:
            self.queue.append(self.in_flight)
        self.in_flight = fetched
        assert len(self.queue) + int(self.in_flight is not None) <= QUEUE_DEPTH
        return outputs
