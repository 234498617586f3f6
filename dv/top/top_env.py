"""Harness driver shared by the top-level tests."""

import os
import random
from dataclasses import dataclass
from pathlib import Path

import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from regmap import RegisterMap

REGS = RegisterMap()
NUM_ANT = int(os.environ.get("CK_NUM_ANT", "1"))
BUILD_DIR = Path(os.environ.get("CK_BUILD_DIR", "."))
MAX_ANT = 4
PAIR_BITS = 48

# Usual run length, and the longest run that the harness memory holds
MAX_CYCLES = 1 << 16
HARNESS_CYCLES = 1 << 18


@dataclass
class Beat:
    index: int
    cycle: int
    lanes: list
    last: int
    user: int
    raw: str = ""

    @property
    def pkt_first(self):
        return self.user & 1

    @property
    def pkt_last(self):
        return (self.user >> 1) & 1

    @property
    def early_end(self):
        return (self.user >> 2) & 1


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def unpack_lanes(tdata):
    """Split an 80-bit beat into two (I, Q, weight) lanes, lane 0 in the low bits."""
    lanes = []
    for lane in range(2):
        word = tdata >> (40 * lane)
        lanes.append((signed(word, 16), signed(word >> 16, 16), (word >> 32) & 0xFF))
    return lanes


def drive_setup(dut, address, data, write, strobe, prot):
    """Drive an APB setup phase's address, data and controls, penable low; psel is the caller's."""
    dut.penable.value = 0
    dut.pwrite.value = int(write)
    dut.paddr.value = address
    dut.pwdata.value = data & 0xFFFFFFFF
    dut.pstrb.value = strobe if write else 0
    dut.pprot.value = prot


async def access_phase(dut):
    """Raise penable and return pready, prdata and pslverr as the access phase shows them, None where unknown."""
    dut.penable.value = 1
    await Timer(1, unit="ps")
    ready = int(dut.pready.value)
    data = int(dut.prdata.value) if dut.prdata.value.is_resolvable else None
    error = int(dut.pslverr.value) if dut.pslverr.value.is_resolvable else None
    return ready, data, error


class Apb:
    """APB4 master on the harness pins, one access at a time, no wait states expected."""

    def __init__(self, dut, seed=5):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = []

    async def access(self, address, data=0, write=False, strobe=0xF):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.psel.value = 1
        drive_setup(dut, address, data, write, strobe, self.rng.randrange(8))
        await FallingEdge(dut.clk)
        ready, rdata, error = await access_phase(dut)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        assert ready == 1, f"APB {'write' if write else 'read'} {address:#05x}: pready low in the access phase"
        assert rdata is not None and error is not None, f"APB {address:#05x}: unknown prdata or pslverr"
        return rdata, error

    async def read(self, address):
        data, error = await self.access(address)
        return data, error

    async def write(self, address, data, strobe=0xF):
        _, error = await self.access(address, data, True, strobe)
        return error

    async def read_ok(self, address):
        data, error = await self.read(address)
        assert error == 0, f"read {address:#05x}: unexpected pslverr"
        return data

    async def write_ok(self, address, data, strobe=0xF):
        error = await self.write(address, data, strobe)
        assert error == 0, f"write {address:#05x} <- {data:#010x}: unexpected pslverr"


SVA_BASE = {"errors": 0}


def idle_inputs(dut):
    """Park the harness inputs and note the assertion count at the start of a test."""
    if dut.sva_errors.value.is_resolvable:
        SVA_BASE["errors"] = int(dut.sva_errors.value)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = 0
    dut.pwdata.value = 0
    dut.pstrb.value = 0
    dut.pprot.value = 0
    dut.run_start.value = 0
    dut.run_id.value = 0
    dut.stim_length.value = 0
    dut.ready_length.value = 0
    dut.ready_default.value = 1
    dut.ready_on_valid.value = 0


async def reset(dut, cycles=4):
    """Hold reset for some cycles and release it just after a rising edge."""

    # Make a falling edge at time zero too, so the asynchronous reset acts before the first clock edge
    if get_sim_time(unit="ps") == 0:
        dut.rst_n.value = 1
        await Timer(100, unit="ps")
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, cycles)
    await RisingEdge(dut.clk)
    await Timer(100, unit="ps")
    dut.rst_n.value = 1


async def start(dut):
    idle_inputs(dut)
    await reset(dut)
    return Apb(dut)


class Runner:
    """Writes run files, starts runs and reads back what the harness recorded."""

    # Number runs across the tests of a module, so every run keeps its files
    count = 0

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.run_id = 0

    def path(self, kind, run_id, suffix):
        return BUILD_DIR / f"{kind}_{run_id}.{suffix}"

    async def run(self, stimulus=None, ready=None, ready_default=1, ready_on_valid=False):
        """Start a run with per-cycle stimulus (valid mask, pair per antenna) and a ready pattern."""
        Runner.count += 1
        self.run_id = Runner.count
        run_id = self.run_id
        cycles = 0 if stimulus is None else len(stimulus[0])
        ready_cycles = 0 if ready is None else len(ready)
        assert cycles <= HARNESS_CYCLES and ready_cycles <= HARNESS_CYCLES, "run too long for the harness"
        if cycles:
            write_stimulus(self.path("stim", run_id, "hex"), *stimulus)
        if ready_cycles:
            self.path("ready", run_id, "hex").write_text("".join(f"{int(bit) & 1:x}\n" for bit in ready))
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.run_id.value = run_id
        dut.stim_length.value = cycles
        dut.ready_length.value = ready_cycles
        dut.ready_default.value = ready_default
        dut.ready_on_valid.value = int(ready_on_valid)
        dut.run_start.value = 1
        await FallingEdge(dut.clk)
        dut.run_start.value = 0
        dut._log.info(f"{self.name}: run {run_id} started, {cycles} stimulus cycles, "
                      f"{ready_cycles} ready cycles")
        return run_id

    def beats(self, run_id):
        beats = []
        for line in self.path("beats", run_id, "txt").read_text().splitlines():
            fields = line.split()
            assert len(fields) == 5, f"unparsed beat record: {line!r}"

            # Keep a beat with unknown bits, so that the comparison names it
            known = not any(ch in fields[2].lower() for ch in "xz") and fields[3].isdigit() and fields[4].isdigit()
            beats.append(Beat(index=int(fields[0]), cycle=int(fields[1]),
                              lanes=unpack_lanes(int(fields[2], 16)) if known else None,
                              last=int(fields[3]) if known else -1, user=int(fields[4]) if known else -1,
                              raw=" ".join(fields[2:])))
        return beats

    def start_cycle(self, run_id):
        for line in self.path("events", run_id, "txt").read_text().splitlines():
            fields = line.split()
            if len(fields) == 3 and fields[1] == "start":
                return int(fields[0])
        raise AssertionError(f"run {run_id} has no start record")

    def events(self, run_id):
        events = []
        for line in self.path("events", run_id, "txt").read_text().splitlines():
            fields = line.split()
            assert len(fields) == 3, f"unparsed event record: {line!r}"
            if fields[1] == "start":
                continue
            events.append((int(fields[0]), fields[1], int(fields[2])))
        return events


def write_stimulus(path, valid, pairs):
    """Write one hex word per cycle: antenna valids above the four pair fields.

    valid is a per-cycle array of antenna bit masks, pairs an array
    [cycle, antenna, 4] of 12-bit parts (I0, Q0, I1, Q1).
    """
    valid = np.asarray(valid, dtype=np.int64)
    pairs = np.asarray(pairs, dtype=np.int64) & 0xFFF
    lines = []
    for cycle in range(len(valid)):
        word = int(valid[cycle]) << (MAX_ANT * PAIR_BITS)
        for a in range(pairs.shape[1]):
            i0, q0, i1, q1 = (int(v) for v in pairs[cycle, a])
            word |= (i0 | q0 << 12 | i1 << 24 | q1 << 36) << (PAIR_BITS * a)
        lines.append(f"{word:049x}\n")
    Path(path).write_text("".join(lines))


def pairs_from_samples(samples):
    """Turn complex samples [antenna, n] (n even) into pair parts [n/2, antenna, 4]."""
    samples = np.atleast_2d(samples)
    count = samples.shape[1] // 2
    parts = np.zeros((count, samples.shape[0], 4), np.int64)
    parts[:, :, 0] = samples[:, 0:2 * count:2].real.T
    parts[:, :, 1] = samples[:, 0:2 * count:2].imag.T
    parts[:, :, 2] = samples[:, 1:2 * count:2].real.T
    parts[:, :, 3] = samples[:, 1:2 * count:2].imag.T
    return parts


def spread_with_gaps(parts, gap_pattern, mask):
    """Insert cycles with every valid low where gap_pattern (per output cycle) is set.

    Returns the valid masks and pairs of every cycle; samples keep their order.
    """
    valid = []
    out = []
    blank = np.zeros(parts.shape[1:], np.int64)
    index = 0
    cycle = 0
    while index < len(parts):
        if cycle < len(gap_pattern) and gap_pattern[cycle]:
            valid.append(0)
            out.append(blank)
        else:
            valid.append(mask)
            out.append(parts[index])
            index += 1
        cycle += 1
    return np.array(valid), np.array(out)


async def wait_stimulus_done(dut, limit):
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if int(dut.stim_done.value):
            return
    raise AssertionError(f"stimulus not finished after {limit} cycles")


async def check_assertions(dut):
    await ReadOnly()
    errors = int(dut.sva_errors.value) - SVA_BASE["errors"]
    assert errors == 0, f"{errors} harness assertion failures in this test"
