"""Symbol buffer model."""

from dataclasses import dataclass, field

DEPTH = 384
SYMBOL = 192


@dataclass
class Word:
    beat: dict
    early_end: bool = False


@dataclass
class CycleOutput:
    """What the port shows during one cycle, and the strobes of that cycle."""
    tvalid: bool
    word: Word
    transfer: bool
    drop: bool
    early_end_lost: bool


@dataclass
class OutBuffer:
    """Cycle model of the ring, the admission rules and the two-register output queue."""
    ring: list = field(default_factory=lambda: [None] * DEPTH)
    write: int = 0
    slot: int = 0
    fetch: int = 0
    held: int = 0
    visible: int = 0
    queue: list = field(default_factory=list)
    in_flight: Word = None
    open: bool = False
    partial: int = 0
    committed_word: int = None
    drop_next: bool = False
    lost_next: bool = False

    def _end_packet(self):
        """Mark the newest committed beat of the packet, or report the mark as lost."""
        marked = False
        if self.committed_word is not None:
            word = self.ring[self.committed_word]
            in_ring = (self.committed_word - self.fetch) % DEPTH < self.visible
            in_second = len(self.queue) == 2 and self.queue[1] is word
            if in_ring or self.in_flight is word or in_second:
                word.early_end = True
                marked = True
        self.lost_next = not marked
        self.open = False
        self.committed_word = None

    def _remove_partial(self):
        self.held -= self.partial
        self.write = self.slot
        self.partial = 0

    def step(self, beat=None, enable=True, tready=True, reset=False):
        """Advance one cycle with an optional arriving beat.

        With reset, the port shows the state at the start of the cycle and
        the buffer is empty at its end.
        """
        drop_now, lost_now = self.drop_next, self.lost_next
        self.drop_next = self.lost_next = False
        tvalid = bool(self.queue)
        head = self.queue[0] if tvalid else None

        # Empty the ring, the queue and any open packet
        if reset:
            self.__init__()
            return CycleOutput(tvalid=tvalid, word=head, transfer=False, drop=drop_now, early_end_lost=lost_now)

        leaving = tvalid and tready

        # Decide the fetch from the state at the start of the cycle
        occupancy = len(self.queue) + (self.in_flight is not None) - leaving
        fetched = None
        if self.visible > 0 and occupancy < 2:
            fetched = self.ring[self.fetch]
        held_at_start = self.held

        # Admit or drop the arriving beat
        if not enable:
            if self.open:
                self._remove_partial()
                self._end_packet()
        elif beat is not None:
            if not self.open and beat["pkt_first"]:
                self.open = True
                self.partial = 0
                self.committed_word = None
            if self.open:
                if held_at_start >= DEPTH:
                    self._remove_partial()
                    self.drop_next = True
                    self._end_packet()
                else:
                    self.ring[self.write] = Word(beat=beat)
                    self.held += 1
                    self.partial += 1
                    if self.partial == SYMBOL:
                        self.visible += SYMBOL
                        self.committed_word = self.write
                        self.partial = 0
                        self.slot = (self.slot + SYMBOL) % DEPTH
                        self.write = self.slot
                    else:
                        self.write += 1
                    if beat["pkt_last"]:
                        self.open = False
                        self.committed_word = None

        # Move the output queue
        if leaving:
            self.queue.pop(0)
        if self.in_flight is not None:
            self.queue.append(self.in_flight)
        self.in_flight = fetched
        if fetched is not None:
            self.fetch = (self.fetch + 1) % DEPTH
            self.held -= 1
            self.visible -= 1
        return CycleOutput(tvalid=tvalid, word=head, transfer=leaving, drop=drop_now, early_end_lost=lost_now)


def run(arrivals, cycles, ready=None, enable=None):
    """Run the buffer for a number of cycles.

    arrivals maps a cycle to the beat arriving in it; ready and enable map a
    cycle to the level of m_axis_tready and enable (high when absent).
    Returns the transfers as (cycle, beat, early_end) and the strobe cycles.
    """
    buffer = OutBuffer()
    transfers = []
    drops = []
    lost = []
    for cycle in range(cycles):
        out = buffer.step(arrivals.get(cycle), (enable or {}).get(cycle, True), (ready or {}).get(cycle, True))
        if out.transfer:
            transfers.append((cycle, out.word.beat, out.word.early_end))
        if out.drop:
            drops.append(cycle)
        if out.early_end_lost:
            lost.append(cycle)
    return transfers, drops, lost
