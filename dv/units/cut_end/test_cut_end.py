"""Cut packet end tests, written from the framer section's rule for cut packets below the framer."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

BEATS = 192
GAP = 96
TUSER_FIRST = 1
TUSER_LAST = 2
TUSER_EARLY = 4


def log(message):
    print(f"cut end: {message}", flush=True)


class Bench:
    """Drives the equalizer's beats, the framer's cut strobes and the abort; records the stream."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.stream = []
        self.ends = []
        self.lost = []
        self.early_end_lost = []
        self.next_value = 1
        self.events = {}

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for name in ("rst_n", "seq_abort", "cut", "cut_data0", "cut_data1", "beat_valid", "beat_value",
                     "beat_last", "beat_first", "beat_pkt_last", "beat_pkt"):
            getattr(dut, name).value = 0
        dut.enable.value = 1
        dut.m_axis_tready.value = 1
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        """Sample every cycle at its falling edge, after the drivers have written that cycle's inputs."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value):
                value = int(dut.m_axis_tdata.value) & 0xFFFF
                self.stream.append((value, int(dut.m_axis_tlast.value), int(dut.m_axis_tuser.value)))
            if int(dut.end_now.value):
                self.ends.append(self.cycle)
            lost = int(dut.lost.value)
            if lost:
                self.lost.append((self.cycle, lost))
            if int(dut.early_end_lost.value):
                self.early_end_lost.append(self.cycle)

    def schedule(self, cycle, **fields):
        self.events.setdefault(cycle, {}).update(fields)

    async def symbols(self, pkt, count, first=True, last=True):
        """Deliver count symbols of one packet, 192 beats each with a gap between symbols. Return the
        cycle of each symbol's last beat and the value of that beat."""
        dut = self.dut
        ends = []
        for symbol in range(count):
            for beat in range(BEATS):
                await self.step()
                dut.beat_valid.value = 1
                dut.beat_pkt.value = pkt
                dut.beat_value.value = self.next_value
                dut.beat_first.value = int(first and symbol == 0 and beat == 0)
                dut.beat_last.value = int(beat == BEATS - 1)
                dut.beat_pkt_last.value = int(last and symbol == count - 1 and beat == BEATS - 1)
                if beat == BEATS - 1:
                    ends.append((self.cycle + 1, self.next_value))
                self.next_value += 1
            await self.idle(GAP)
        return ends

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()
            self.dut.beat_valid.value = 0

    async def step(self):
        """Move to the next cycle and drive its strobes, each for one cycle."""
        await FallingEdge(self.dut.clk)
        self.apply_events()

    def apply_events(self):
        dut = self.dut
        fields = self.events.pop(self.cycle + 1, {})
        dut.cut.value = fields.get("cut", 0)
        dut.cut_data0.value = fields.get("cut_data0", 0)
        dut.cut_data1.value = fields.get("cut_data1", 0)
        dut.seq_abort.value = fields.get("seq_abort", 0)
        if "enable" in fields:
            dut.enable.value = fields["enable"]

    async def drain(self):
        await self.idle(4 * BEATS)


def check_packet(name, stream, values, early_end):
    """A delivered packet: its beats in order, pkt_first on the first, and either pkt_last or the early-end
    mark on the last, and no other mark."""
    got = [beat for beat in stream if beat[0] in values]
    assert [beat[0] for beat in got] == list(values), f"{name}: {len(got)} of {len(values)} beats delivered"
    for index, (value, last, user) in enumerate(got):
        want = 0
        if index == 0:
            want |= TUSER_FIRST
        if index == len(values) - 1:
            want |= TUSER_EARLY if early_end else TUSER_LAST
        assert user == want, f"{name}: beat {index} tuser {user:#x}, expected {want:#x}"
        assert last == int(index % BEATS == BEATS - 1), f"{name}: beat {index} tlast {last}"


@cocotb.test()
async def cut_packet_ends_after_its_last_symbol(dut):
    """A packet cut after three data windows delivers three symbols, the last beat marked as the early end,
    and the symbol buffer's enable is low in the cycle after that beat only; the next packet follows cleanly."""
    bench = Bench(dut)
    await bench.start()
    bench.schedule(bench.cycle + 300, cut=0b01, cut_data0=3)
    first_value = bench.next_value
    ends = await bench.symbols(0, 3, last=False)
    cut_values = range(first_value, bench.next_value)
    next_value = bench.next_value
    await bench.symbols(1, 2)
    await bench.drain()
    assert bench.ends == [ends[-1][0] + 1], f"enable held low in {bench.ends}, expected {ends[-1][0] + 1}"
    check_packet("cut packet", bench.stream, cut_values, early_end=True)
    check_packet("next packet", bench.stream, range(next_value, bench.next_value), early_end=False)
    assert not bench.lost and not bench.early_end_lost, f"lost {bench.lost}, {bench.early_end_lost}"
    log(f"cut after 3 symbols: end in cycle {bench.ends[0]}, last beat marked, next packet complete")


@cocotb.test()
async def cut_without_data_window(dut):
    """A cut with no data window issued reports the lost mark with the strobe and leaves the stream alone."""
    bench = Bench(dut)
    await bench.start()
    strobe = bench.cycle + 200
    bench.schedule(strobe, cut=0b10, cut_data1=0)
    first_value = bench.next_value
    await bench.symbols(0, 2)
    await bench.drain()
    assert bench.lost == [(strobe, 0b10)], f"lost strobes {bench.lost}, expected {[(strobe, 0b10)]}"
    assert not bench.ends, f"enable held low in {bench.ends}"
    check_packet("other packet", bench.stream, range(first_value, bench.next_value), early_end=False)
    log(f"cut with no data window: lost mark reported in cycle {strobe}, other packet complete")


@cocotb.test()
async def cut_forgotten_on_abort(dut):
    """seq_abort in the cycle of the cut strobe forgets the pending end: a later packet on the same bit with
    more symbols completes normally."""
    bench = Bench(dut)
    await bench.start()
    strobe = bench.cycle + 300
    bench.schedule(strobe, cut=0b01, cut_data0=2, seq_abort=1)
    bench.schedule(strobe, enable=0)
    bench.schedule(strobe + 1, enable=1)
    await bench.symbols(0, 1, last=False)
    await bench.idle(400)
    next_value = bench.next_value
    await bench.symbols(0, 3)
    await bench.drain()
    assert not bench.ends, f"enable held low in {bench.ends} after the abort"
    check_packet("packet after the abort", bench.stream, range(next_value, bench.next_value), early_end=False)
    log("abort in the cut cycle: pending end forgotten, next packet complete")


@cocotb.test()
async def cut_of_dropped_packet(dut):
    """A packet that the symbol buffer dropped on a long stall is cut afterwards: the stream shows the drop
    only, and the end finds no open packet."""
    bench = Bench(dut)
    await bench.start()
    dut.m_axis_tready.value = 0
    bench.schedule(bench.cycle + 300, cut=0b01, cut_data0=4)
    first_value = bench.next_value
    ends = await bench.symbols(0, 4, last=False)
    dut.m_axis_tready.value = 1
    await bench.drain()
    assert bench.ends == [ends[-1][0] + 1], f"enable held low in {bench.ends}"
    got = [beat for beat in bench.stream if beat[0] >= first_value]
    assert len(got) == 2 * BEATS, f"{len(got)} beats delivered, expected the two symbols that fitted"
    marks = [index for index, beat in enumerate(got) if beat[2] & TUSER_EARLY]
    assert marks == [2 * BEATS - 1], f"early-end marks at beats {marks}, expected only the drop's"
    assert not bench.early_end_lost, f"early_end_lost at {bench.early_end_lost}"
    log("cut of a dropped packet: the stream shows the drop only")
