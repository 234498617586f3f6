"""Symbol buffer tests against the reference model's cycle model."""

import os
import random
from dataclasses import dataclass
from pathlib import Path

import cocotb

from ck_model import out_buffer
from unit_port import play_words

SYMBOL_BEATS = out_buffer.SYMBOL
SEED = 1220
EQ_LATENCY = 110
PASS_CYCLES = 201
PERIOD = {64: 288, 128: 320}
EARLY_END = 4
PKT_FIRST = 1
PKT_LAST = 2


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
class Expected:
    """Port values of one cycle from the model; head is (data, last, user) or None."""

    tvalid: bool
    head: tuple
    drop: bool
    early_end_lost: bool


class Model:
    """The reference model's buffer stepped with the inputs of one cycle."""

    def __init__(self):
        self.buffer = out_buffer.OutBuffer()
        self.drops = 0
        self.marks = 0
        self.lost = 0

    def step(self, cycle):
        beat = None
        if cycle.beat_valid:
            beat = {"data": cycle.data, "last": cycle.last, "pkt_first": cycle.pkt_first, "pkt_last": cycle.pkt_last}
        out = self.buffer.step(beat, cycle.enable, cycle.tready, reset=not cycle.rst_n)
        head = None
        if out.tvalid:
            word = out.word
            user = int(word.beat["pkt_first"]) | (int(word.beat["pkt_last"]) << 1) | (int(word.early_end) << 2)
            head = (word.beat["data"], bool(word.beat["last"]), user)
            self.marks += int(out.transfer and word.early_end)
        self.drops += int(out.drop)
        self.lost += int(out.early_end_lost)
        return Expected(out.tvalid, head, out.drop, out.early_end_lost)


def stall_bound(period):
    """Longest stall without a drop for the worst pilot table, from the specification."""
    return 2 * period - 200


def worst_offsets():
    """All nine empty cycles of the pass between beat 2 and beat 3."""
    return [j if j <= 2 else j + 9 for j in range(SYMBOL_BEATS)]


def random_offsets(rng):
    gaps = sorted(rng.sample(range(PASS_CYCLES), PASS_CYCLES - SYMBOL_BEATS))
    return [c for c in range(PASS_CYCLES) if c not in gaps]


class Timeline:
    """Inputs of every cycle of one run."""

    def __init__(self, length, rng):
        self.cycles = [Cycle() for _ in range(length)]
        self.rng = rng
        self.packets = []
        self.set_reset(0, 3)

    def set_reset(self, start, count):
        for c in range(start, start + count):
            self.cycles[c].rst_n = False

    def set_tready(self, start, stop, value):
        for c in range(start, min(stop, len(self.cycles))):
            self.cycles[c].tready = value

    def set_enable(self, start, stop, value):
        for c in range(start, min(stop, len(self.cycles))):
            self.cycles[c].enable = value

    def add_packet(self, base, symbols, period, pkt_bit, offsets=None):
        """Place a packet whose symbol k starts its pass at base + k period + EQ_LATENCY."""
        beats = []
        for k in range(symbols):
            pattern = offsets if offsets is not None else random_offsets(self.rng)
            for j, offset in enumerate(pattern):
                cycle = self.cycles[base + k * period + EQ_LATENCY + offset]
                assert not cycle.beat_valid, "two beats in one cycle"
                cycle.beat_valid = True
                cycle.data = self.rng.getrandbits(80)
                cycle.last = j == SYMBOL_BEATS - 1
                cycle.pkt_first = k == 0 and j == 0
                cycle.pkt_last = k == symbols - 1 and j == SYMBOL_BEATS - 1
                cycle.pkt = pkt_bit
                beats.append(cycle.data)
        self.packets.append(beats)
        return beats

    def visible_cycle(self, base, symbol, period, offsets):
        """First cycle in which a symbol can be fetched."""
        return base + symbol * period + EQ_LATENCY + offsets[-1] + 1

    def words(self):
        words = []
        for c in self.cycles:
            word = c.data | (int(c.last) << 80) | (int(c.pkt_first) << 81) | (int(c.pkt_last) << 82)
            word |= (c.pkt << 83) | (int(c.beat_valid) << 84) | (int(c.enable) << 85)
            word |= (int(c.tready) << 86) | (int(c.rst_n) << 87)
            words.append(word)
        return words


def work_dir():
    path = Path(cocotb.plusargs.get("ck_dir") or os.environ["CK_BUILD_DIR"])
    path.mkdir(parents=True, exist_ok=True)
    return path


def parse_bits(text, low, width):
    """Bits low..low+width-1 of a hex word, or None if any of them is unknown."""
    bits = "".join(format(int(ch, 16), "04b") if ch in "0123456789abcdefABCDEF" else "xxxx" for ch in text)
    field = bits[len(bits) - low - width : len(bits) - low]
    return None if "x" in field else int(field, 2)


class Run:
    """Observed outputs of one run, checked cycle by cycle against the model."""

    def __init__(self, timeline, lines, log, name):
        self.log = log
        self.name = name
        self.transfers = []
        self.drops = []
        self.lost = []
        self.tvalid = []
        self.errors = []
        self.model = Model()
        first_check = next(i for i, c in enumerate(timeline.cycles) if not c.rst_n) + 1
        for i, cycle in enumerate(timeline.cycles):
            expected = self.model.step(cycle)
            if i < first_check:
                self.tvalid.append(False)
                continue
            control = parse_bits(lines[i], 84, 3)
            if control is None:
                self.error(i, f"unknown control output {lines[i]}")
                self.tvalid.append(False)
                continue
            tvalid = bool(control & 1)
            drop = bool(control & 2)
            lost = bool(control & 4)
            payload = parse_bits(lines[i], 0, 84)
            if tvalid and payload is None:
                self.error(i, f"unknown payload {lines[i]}")
                payload = 0
            payload = payload or 0
            data = payload & ((1 << 80) - 1)
            last = bool((payload >> 80) & 1)
            user = (payload >> 81) & 7
            self.tvalid.append(tvalid)
            if tvalid != expected.tvalid:
                self.error(i, f"tvalid {int(tvalid)}, expected {int(expected.tvalid)}")
            elif tvalid and (data, last, user) != expected.head:
                self.error(i, f"head {(hex(data), last, user)}, expected {expected.head}")
            if drop != expected.drop:
                self.error(i, f"drop {int(drop)}, expected {int(expected.drop)}")
            if lost != expected.early_end_lost:
                self.error(i, f"early_end_lost {int(lost)}, expected {int(expected.early_end_lost)}")
            if tvalid and cycle.tready and cycle.rst_n:
                self.transfers.append((i, data, last, user))
            if drop:
                self.drops.append(i)
            if lost:
                self.lost.append(i)
        log.info(
            "%s: %d cycles, %d transfers, %d drops, %d lost marks, model: %d drops, %d marks delivered, %d lost",
            name,
            len(timeline.cycles),
            len(self.transfers),
            len(self.drops),
            len(self.lost),
            self.model.drops,
            self.model.marks,
            self.model.lost,
        )

    def error(self, cycle, message):
        self.errors.append(f"cycle {cycle}: {message}")

    def check(self, condition, message):
        if not condition:
            self.errors.append(message)

    def delivered(self, beats):
        """Transfers whose data belongs to the given beats, in order."""
        wanted = set(beats)
        return [t for t in self.transfers if t[1] in wanted]

    def finish(self):
        for message in self.errors[:12]:
            self.log.error("%s: %s", self.name, message)
        assert not self.errors, f"{self.name}: {len(self.errors)} mismatches"
        self.log.info("%s: passed", self.name)


async def run_timeline(dut, timeline, name):
    words = [f"{word:x}" for word in timeline.words()]
    lines = await play_words(dut, work_dir(), "out_buffer", name, words)
    assert len(lines) >= len(timeline.cycles), f"{name}: {len(lines)} output lines for {len(timeline.cycles)} cycles"
    return Run(timeline, lines, dut._log, name)


def check_packet(run, beats, label, early_end_at=None):
    """A whole packet arrives in order with its marks, or a cut one ends with a mark."""
    got = run.delivered(beats)
    expected_count = len(beats) if early_end_at is None else early_end_at
    run.check(len(got) == expected_count, f"{label}: {len(got)} beats delivered, expected {expected_count}")
    run.check([t[1] for t in got] == beats[: len(got)], f"{label}: beats out of order")
    for n, (_, _, last, user) in enumerate(got):
        run.check(last == (n % SYMBOL_BEATS == SYMBOL_BEATS - 1), f"{label}: tlast wrong on beat {n}")
        run.check(bool(user & PKT_FIRST) == (n == 0), f"{label}: pkt_first wrong on beat {n}")
        run.check(bool(user & PKT_LAST) == (early_end_at is None and n == len(beats) - 1), f"{label}: pkt_last wrong on beat {n}")
        marked = early_end_at is not None and n == early_end_at - 1
        run.check(bool(user & EARLY_END) == marked, f"{label}: early_end wrong on beat {n}")


@cocotb.test()
async def test_random(dut):
    """Random packets, gaps, stalls and random tready at both CP values."""
    rng = random.Random(SEED)
    for cp in (64, 128):
        period = PERIOD[cp]
        timeline = Timeline(60000, rng)
        base = 10
        pkt_bit = 0
        while base + 6 * period + 600 < 56000:
            symbols = rng.randint(1, 5)
            timeline.add_packet(base, symbols, period, pkt_bit)
            base += symbols * period + rng.choice([0, rng.randint(1, 900)])
            pkt_bit ^= 1
        # Mix per-cycle random ready with long stalls
        c = 0
        while c < len(timeline.cycles):
            if rng.random() < 0.12:
                length = rng.randint(100, 800)
                timeline.set_tready(c, c + length, False)
            else:
                length = rng.randint(20, 400)
                density = rng.choice([1.0, 0.9, 0.6, 0.3])
                for i in range(c, min(c + length, len(timeline.cycles))):
                    timeline.cycles[i].tready = rng.random() < density
            c += length
        # Clear enable twice and reset once, in mid-traffic
        timeline.set_enable(18000, 18040, False)
        timeline.set_enable(40000, 40300, False)
        timeline.set_reset(30000, 4)
        run = await run_timeline(dut, timeline, f"random CP {cp}")
        run.check(run.model.drops > 0 and run.model.marks > 0, "random traffic made no drop or no mark")
        run.check(len(run.transfers) > 10000, "random traffic delivered too little")
        run.finish()


@cocotb.test()
async def test_stall_bound(dut):
    """Stalls at the stated bound pass, one cycle longer drops, at both CP values."""
    rng = random.Random(SEED + 1)
    offsets = worst_offsets()
    for cp in (64, 128):
        period = PERIOD[cp]
        bound = stall_bound(period)
        for stall, shift, drops_expected in ((bound, 0, 0), (bound + 1, 0, 1), (bound, -40, 0), (bound, 90, 0)):
            timeline = Timeline(6 * period + 1500, rng)
            base = 20
            beats = timeline.add_packet(base, 5, period, 0, offsets)
            start = timeline.visible_cycle(base, 0, period, offsets) + shift
            timeline.set_tready(start, start + stall, False)
            run = await run_timeline(dut, timeline, f"CP {cp} stall {stall} from {shift:+d}")
            run.check(len(run.drops) == drops_expected, f"{len(run.drops)} drops, expected {drops_expected}")
            if drops_expected == 0:
                check_packet(run, beats, "stalled packet")
            else:
                check_packet(run, beats, "dropped packet", early_end_at=2 * SYMBOL_BEATS)
            run.finish()


@cocotb.test()
async def test_drop_rollback(dut):
    """A drop removes the partial symbol, marks the packet's end, and the next packet is clean."""
    rng = random.Random(SEED + 2)
    period = PERIOD[64]
    offsets = worst_offsets()
    timeline = Timeline(12 * period, rng)
    base = 20
    first = timeline.add_packet(base, 4, period, 0, offsets)
    start = timeline.visible_cycle(base, 0, period, offsets)
    timeline.set_tready(start, start + 500, False)
    second = timeline.add_packet(base + 5 * period, 3, period, 1)
    run = await run_timeline(dut, timeline, "drop and next packet")
    run.check(len(run.drops) == 1, f"{len(run.drops)} drops, expected 1")
    run.check(not run.lost, "the mark of the dropped packet was lost")
    check_packet(run, first, "dropped packet", early_end_at=2 * SYMBOL_BEATS)
    check_packet(run, second, "next packet")
    run.finish()


@cocotb.test()
async def test_complete_packet_not_marked(dut):
    """A packet dropped at its first symbol leaves the complete packet before it unmarked."""
    rng = random.Random(SEED + 3)
    period = PERIOD[64]
    offsets = worst_offsets()
    timeline = Timeline(12 * period, rng)
    base = 20
    complete = timeline.add_packet(base, 2, period, 0, offsets)
    dropped = timeline.add_packet(base + 2 * period, 2, period, 1, offsets)
    start = timeline.visible_cycle(base, 0, period, offsets)
    timeline.set_tready(start, start + 600, False)
    after = timeline.add_packet(base + 6 * period, 1, period, 0)
    run = await run_timeline(dut, timeline, "complete packet at a full buffer")
    run.check(len(run.drops) == 1, f"{len(run.drops)} drops, expected 1")
    run.check(len(run.lost) == 1, f"{len(run.lost)} lost marks, expected 1")
    check_packet(run, complete, "complete packet")
    run.check(not run.delivered(dropped), "beats of the dropped packet were delivered")
    check_packet(run, after, "next packet")
    run.finish()


@cocotb.test()
async def test_early_end_positions(dut):
    """Disable with the newest committed beat at the head, behind it, in flight, and in the RAM."""
    rng = random.Random(SEED + 4)
    period = PERIOD[64]
    offsets = worst_offsets()
    base = 20
    visible = Timeline(8 * period, rng).visible_cycle(base, 0, period, offsets)
    # Beat j of a symbol is fetched in cycle visible + j and heads the queue from visible + 2 + j
    # Each case: stall start, stall end, disable cycle, whether the mark lands
    head_stall = visible + 2 + 191
    queue_stall = visible + 2 + 190
    cases = [
        ("at the head", head_stall, head_stall + 25, head_stall + 5, False),
        ("in the queue", queue_stall, queue_stall + 25, queue_stall + 5, True),
        ("moving to the head", queue_stall, queue_stall + 5, queue_stall + 5, True),
        ("in flight", None, None, visible + 192, True),
        ("in the RAM", None, None, visible + 100, True),
    ]
    for label, stall_from, stall_to, disable_at, marked in cases:
        timeline = Timeline(8 * period, rng)
        beats = timeline.add_packet(base, 3, period, 0, offsets)
        if stall_from is not None:
            timeline.set_tready(stall_from, stall_to, False)
        timeline.set_enable(disable_at, disable_at + 1, False)
        after = timeline.add_packet(base + 4 * period, 1, period, 1)
        run = await run_timeline(dut, timeline, f"early end with the beat {label}")
        if marked:
            check_packet(run, beats, label, early_end_at=SYMBOL_BEATS)
            run.check(not run.lost, f"{label}: mark reported lost")
        else:
            got = run.delivered(beats)
            run.check(len(got) == SYMBOL_BEATS, f"{label}: {len(got)} beats delivered")
            run.check(all(not (t[3] & EARLY_END) for t in got), f"{label}: a presented beat was changed")
            run.check(len(run.lost) == 1, f"{label}: {len(run.lost)} lost marks, expected 1")
        check_packet(run, after, f"{label}: next packet")
        run.finish()


@cocotb.test()
async def test_enable_clear(dut):
    """Enable cleared mid-packet: the partial symbol goes, committed beats stay, the next packet is clean."""
    rng = random.Random(SEED + 5)
    period = PERIOD[128]
    timeline = Timeline(10 * period, rng)
    base = 20
    cut = timeline.add_packet(base, 4, period, 0)
    off_at = base + period + EQ_LATENCY + 100
    timeline.set_tready(off_at - 150, off_at + 30, False)
    timeline.set_enable(off_at, off_at + 200, False)
    after = timeline.add_packet(base + 5 * period, 2, period, 1)
    run = await run_timeline(dut, timeline, "enable cleared mid-packet")
    run.check(not run.drops, "enable clear raised drop")
    check_packet(run, cut, "cut packet", early_end_at=SYMBOL_BEATS)
    check_packet(run, after, "next packet")
    run.finish()


@cocotb.test()
async def test_reset(dut):
    """Reset in mid-traffic, then a beat and a ready stream in the first cycle after reset."""
    rng = random.Random(SEED + 6)
    period = PERIOD[64]
    timeline = Timeline(9 * period, rng)
    base = 20
    before = timeline.add_packet(base, 3, period, 0)
    reset_at = base + period + EQ_LATENCY + 60
    timeline.set_tready(reset_at - 120, reset_at, False)
    timeline.set_reset(reset_at, 3)
    # Silence the old packet after reset, as the units upstream are reset too
    for cycle in timeline.cycles[reset_at:]:
        cycle.beat_valid = False
    first_after = reset_at + 3
    after = timeline.add_packet(first_after - EQ_LATENCY, 2, period, 1, worst_offsets())
    run = await run_timeline(dut, timeline, "reset in mid-traffic")
    run.check(timeline.cycles[first_after].pkt_first, "the test lost its first beat after reset")
    run.check(run.tvalid[reset_at + 1 : first_after + 1] == [False] * 3, "tvalid high during or right after reset")
    run.check(run.tvalid[reset_at], "the stream was not busy when reset came")
    run.check(not run.delivered(before[SYMBOL_BEATS:]), "beats from before reset leaked out")
    check_packet(run, after, "packet after reset")
    run.finish()
