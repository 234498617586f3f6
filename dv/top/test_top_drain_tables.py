"""Table writes in the drain after a disable."""

import dataclasses

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import top_packets as tp
from top_apb import Timed, accesses_at
from top_checks import (BUILD_MASK, DRAIN_MARGIN, QUIET_CYCLES, STATE_SEARCH, configure, model_tables, table_words,
                        wait_beats)
from top_env import NUM_ANT, REGS, Runner, check_assertions, start

NUM_DATA = 12
SNR_DB = 30.0
OFFSET_HZ = 0.0
SYMBOL_BEATS = 192
DRAIN = 1024

# CTRL is cleared while data symbol 2 leaves the stream, with this beat of it accepted in the write's cycle
DISABLE_SYMBOL = 2
DISABLE_BEAT = 96

MOVED_PILOT = 9
MOVE_DELAY = 48

# Silence between the first capture or the enable, whichever is later, and the second packet
GAP_PAIRS = 100

# Null-bin QPSK codes of the rewritten table, which no unit reads but which make every word differ
NULL_QPSK = 2

# Access phases two cycles apart, the closest APB allows
STEP = 2


def moved_pilots(tables, shifts):
    """A copy of the tables with the pilots of shifts moved by their bin offsets, their codes kept."""
    bins = np.array(tables.pilot_bins)
    for entry, shift in shifts.items():
        bins[entry] += shift
    mask = np.zeros(tp.air.FFT_N, bool)
    mask[tp.air.natural_index(bins)] = True
    taken = set(int(b) for b in bins)
    data = np.array([b for b in tp.air.USED_BINS if int(b) not in taken])
    return dataclasses.replace(tables, pilot_bins=bins, pilot_mask=mask, data_bins=data)


def rewritten_tables(tables):
    """Tables of another seed with every pilot one bin up, so that every table word changes."""
    other = moved_pilots(tp.air.make_tables("air/drain-rewrite"), {n: 1 for n in range(tp.air.NUM_PILOTS)})
    qpsk = np.array(other.long_qpsk)
    used = np.zeros(tp.air.FFT_N, bool)
    used[tp.air.natural_index(tp.air.USED_BINS)] = True
    qpsk[~used] = NULL_QPSK
    other = dataclasses.replace(other, long_qpsk=qpsk)
    old = table_words(tables)
    same = [address for address, value in table_words(other).items() if old[address] == value]
    assert not same, f"testbench: the rewritten tables keep the words at {[hex(a) for a in same]}"
    return other


def capture(tables, config, seed, packet, lead=300, tail=0):
    return tp.even(tp.packet_capture(tables, NUM_ANT, config, seed, packet=packet, lead=lead, tail=tail,
                                     snr_db=SNR_DB, offset_hz=OFFSET_HZ, profile="awgn"))


def enable_pattern(disable, enable_at):
    return {cycle: False for cycle in range(disable + 1, enable_at + 1)}


async def access_at(dut, origin, accesses, what, answered=None):
    """Run APB accesses with their access phases in exact model cycles; return (pslverr, prdata) of each.

    Each access is (cycle, address, data), a read when data is None, and
    the cycles rise by at least two. answered, when given, is called with
    the answers so far after each access.
    """
    timed = [Timed(cycle, address, 0 if data is None else data, write=data is not None)
             for cycle, address, data in accesses]

    # Check that writes return a known prdata too
    def check(answers):
        cycle = accesses[len(answers) - 1][0]
        assert answers[-1][1] is not None, f"{what}: unknown pslverr or prdata at model cycle {cycle}"
        if answered is not None:
            answered(answers)

    return await accesses_at(dut, timed, what, origin, check)


def writes_from(first, words):
    return [(first + STEP * n, address, value) for n, (address, value) in enumerate(words.items())]


def reads_from(first, addresses):
    return [(first + STEP * n, address, None) for n, address in enumerate(addresses)]


def expect_writes(refused):
    """Check of a group of writes: each completes with pslverr when refused, without it otherwise."""
    def check(accesses, answers):
        wrong = [f"{address:#05x} at model cycle {cycle}"
                 for (cycle, address, _), (error, _) in zip(accesses, answers) if error != int(refused)]
        if not wrong:
            return None
        kind = "completed without pslverr" if refused else "refused"
        return f"{len(wrong)} of {len(accesses)} writes {kind}, first {wrong[:3]}"
    return check


def expect_reads(words):
    """Check of a group of reads: each completes without pslverr and returns its word."""
    def check(accesses, answers):
        wrong = [f"{address:#05x} reads {data:#x}, expected {words[address]:#x}"
                 for (_, address, _), (error, data) in zip(accesses, answers) if error or data != words[address]]
        return f"{len(wrong)} of {len(accesses)} reads wrong, first {wrong[:3]}" if wrong else None
    return check


def port_strobes(runner, run_id, origin):
    return sorted((cycle - origin, name) for cycle, name, value in runner.events(run_id)
                  if value == 1 and name in ("agc_freeze", "agc_release"))


class DrainCase:
    """Two packets around a disable, with the tables written in the drain and again after it.

    A failed check is noted and the case runs on, so that a table write
    that the drain lets through also shows its effect on the second packet.
    """

    def __init__(self, dut, what, tables, later_tables, seed):
        self.dut = dut
        self.what = what
        self.tables = tables
        self.later_tables = later_tables
        self.seed = seed
        self.config = tp.reset_config(NUM_DATA)
        self.problems = []

        # Place the disable on the model's stream of the first packet received alone
        self.first = capture(tables, self.config, seed, 1)
        clean = tp.rx.receive(self.first, tables, self.config)
        assert len(clean.packets) == 1 and len(clean.stream) == NUM_DATA * SYMBOL_BEATS, (
            f"{what}: the model does not receive the first packet whole")
        self.clean = clean
        self.disable = clean.stream[DISABLE_SYMBOL * SYMBOL_BEATS + DISABLE_BEAT][0]
        self.freeze = [cycle for cycle, name in clean.gain.strobes() if name == "agc_freeze"][0]
        self.stream_start = clean.stream[0][0]
        dut._log.info(f"{what}: model freeze at cycle {self.freeze}, data symbol 0 on the stream from cycle "
                      f"{self.stream_start}, data symbol {DISABLE_SYMBOL} from cycle "
                      f"{clean.stream[DISABLE_SYMBOL * SYMBOL_BEATS][0]}; CTRL cleared at cycle {self.disable}, "
                      f"as beat {DISABLE_BEAT} of data symbol {DISABLE_SYMBOL} leaves")

        # Log the windows that the units still hold in the drain
        for window in clean.packets[0].windows:
            output = window.issue + tp.rx.WINDOW_LATENCY + tp.rx.fft.LATENCY
            if window.issue <= self.disable + 1 and output + tp.rx.fft.LANE_N > self.disable:
                dut._log.info(f"{what}: {window.kind} symbol {window.index} issued at cycle {window.issue}, "
                              f"its bins stored in cycles {output} to {output + tp.rx.fft.LANE_N - 1}")

    @property
    def drain_end(self):
        return self.disable + DRAIN

    def expect(self, enable_at):
        """The run's samples and the model's result, with the later tables from the resume on."""
        what = self.what
        second = capture(self.later_tables, self.config, self.seed, 2, lead=0, tail=600)
        start = max(enable_at, self.first.shape[1] // 2) + GAP_PAIRS
        gap = np.zeros((NUM_ANT, 2 * start - self.first.shape[1]), complex)
        samples = np.concatenate([self.first, gap, second], axis=1)
        pattern = enable_pattern(self.disable, enable_at)
        expected = tp.rx.receive_packets(samples, [self.tables, self.later_tables], [self.config], enable=pattern)
        stream = [beat for _, beat in expected.stream]

        # Check that the model ends the first packet at the disable and receives the second whole
        assert len(expected.packets) == 2, f"{what}: the model finds {len(expected.packets)} packets"
        later = expected.packets[1]
        assert later.decision.ok and len(later.windows) == NUM_DATA + 2, (
            f"{what}: the model does not receive the second packet whole")
        kept = [beat for cycle, beat in self.clean.stream if cycle <= self.disable]
        first_part = len(stream) - NUM_DATA * SYMBOL_BEATS
        assert first_part > len(kept) and first_part % SYMBOL_BEATS == 0, (
            f"{what}: the model delivers {first_part} beats of the first packet")
        assert [dict(beat, early_end=False) for beat in stream[:len(kept)]] == kept, (
            f"{what}: the model's first packet differs from the packet received alone")

        # Check that the later tables change the second packet, so that a table left as it was fails
        unchanged = tp.rx.receive_packets(samples, [self.tables], [self.config], enable=pattern)
        assert [beat for _, beat in unchanged.stream][first_part:] != stream[first_part:], (
            f"{what}: the second packet comes out the same with the first tables")
        self.dut._log.info(f"{what}: model delivers {first_part} beats of the first packet, the last marked as "
                           f"early end: {stream[first_part - 1]['early_end']}, then {NUM_DATA * SYMBOL_BEATS} of "
                           f"the second; strobes {expected.strobes}")
        return samples, expected

    async def run(self, samples, expected, steps):
        """Stream the capture, run each step's accesses in their cycles and compare everything with the model.

        Each step is (label, accesses, check), check giving a problem or None.
        """
        dut = self.dut
        what = self.what
        apb = await start(dut)
        await configure(dut, apb, self.tables, self.config)
        runner = Runner(dut, what)
        valid, pairs = tp.stimulus(samples, BUILD_MASK)
        run_id = await runner.run((valid, pairs))
        origin = runner.start_cycle(run_id) + 1
        dut._log.info(f"{what}: model cycle 0 is harness cycle {origin}, so the freeze falls at "
                      f"{origin + self.freeze}, data symbol 0 leaves from {origin + self.stream_start} and "
                      f"CTRL is cleared at {origin + self.disable}")

        # Run the timed accesses as one sequence, so that steps two cycles apart follow at once
        ends = np.cumsum([len(accesses) for _, accesses, _ in steps]).tolist()

        def answered(answers):
            if len(answers) not in ends:
                return
            label, accesses, check = steps[ends.index(len(answers))]
            problem = check(accesses, answers[-len(accesses):])
            if problem is None:
                dut._log.info(f"{what}: {label}: {len(accesses)} accesses from model cycle {accesses[0][0]} "
                              f"to {accesses[-1][0]} as specified")
            else:
                self.problems.append(f"{label}: {problem}")
                dut._log.error(f"{what}: {label}: {problem}")

        await access_at(dut, origin, [access for _, accesses, _ in steps for access in accesses], what, answered)

        # Compare the stream, the strobes and the registers
        want = [beat for _, beat in expected.stream]
        await wait_beats(dut, len(want), len(valid) + DRAIN_MARGIN, what)
        await ClockCycles(dut.clk, QUIET_CYCLES)
        seen = runner.beats(run_id)
        wrong = tp.compare_beats(seen, want)
        if wrong or len(seen) != len(want):
            self.problems.append(f"{len(seen)} beats against the model's {len(want)}, {len(wrong)} differ, "
                                 f"first: {wrong[:1]}")
        else:
            dut._log.info(f"{what}: {len(seen)} beats as the model")
        strobes = port_strobes(runner, run_id, origin)
        if strobes != expected.strobes:
            self.problems.append(f"strobes {strobes}, model {expected.strobes}")
        await self.check_registers(apb, expected)
        await check_assertions(dut)
        assert not self.problems, f"{what}: {len(self.problems)} checks failed: " + " | ".join(self.problems)
        dut._log.info(f"{what}: beats, strobes, counters, STATE, STATUS and results as the model")

    async def check_registers(self, apb, expected):
        """Compare the counters, STATE, STATUS and the second packet's results with the model."""
        events = [kind for kind, _ in expected.events]
        complete = [p for p in expected.packets if p.decision.ok and len(p.windows) == NUM_DATA + 2]
        words = {REGS.REG_CNT(REGS.CNT_DETECT): events.count("agc_freeze"),
                 REGS.REG_CNT(REGS.CNT_FALSE_TRIG): events.count("false_trig"),
                 REGS.REG_CNT(REGS.CNT_SYNC_FAIL): events.count("sync_fail"),
                 REGS.REG_CNT(REGS.CNT_PACKET): len(complete),
                 REGS.REG_CNT(REGS.CNT_DROP): len(expected.drops),
                 REGS.REG_STATE: STATE_SEARCH}
        words.update(tp.result_registers(expected.packets[-1], self.config))
        status = REGS.STATUS_DETECT | REGS.STATUS_PKT_DONE
        status |= REGS.STATUS_EARLY_END_LOST if expected.early_end_lost else 0
        status |= REGS.STATUS_FALSE_TRIG if "false_trig" in events else 0
        status |= REGS.STATUS_SYNC_FAIL if "sync_fail" in events else 0
        status |= REGS.STATUS_FFT_OVF if any(any(p.overflow) for p in expected.packets) else 0
        words[REGS.REG_STATUS] = status
        for address, value in words.items():
            reading = await apb.read_ok(address)
            if reading != value:
                self.problems.append(f"{address:#05x} reads {reading:#x}, model {value:#x}")


def enable_steps(enable_at):
    return [("ENABLE set", [(enable_at, REGS.REG_CTRL, REGS.CTRL_ENABLE)], expect_writes(False)),
            ("ENABLE read back", [(enable_at + STEP, REGS.REG_CTRL, None)],
             expect_reads({REGS.REG_CTRL: REGS.CTRL_ENABLE}))]


@cocotb.test()
async def pilot_move_refused_in_drain(dut):
    """CTRL cleared while data symbol 2 leaves the stream, pilot 9 moved from bin 37 to bin 38 48 cycles later
    (refused, unchanged), moved again in the first cycle after the drain (accepted), then a 12-symbol packet with
    pilot 9 on bin 38, every beat as the model."""
    what = "pilot move in the drain"
    tables = model_tables()
    moved = moved_pilots(tables, {MOVED_PILOT: 1})
    case = DrainCase(dut, what, tables, moved, "top/drain-tables/pilot")
    address = REGS.REG_PILOT(MOVED_PILOT)
    original = table_words(tables)[address]
    moved_word = table_words(moved)[address]
    assert original & ~REGS.PILOT_BIN_MASK == moved_word & ~REGS.PILOT_BIN_MASK, "testbench: the pilot code changed"
    dut._log.info(f"{what}: pilot {MOVED_PILOT} word {original:#x} on bin {original & REGS.PILOT_BIN_MASK}, "
                  f"moved {moved_word:#x} on bin {moved_word & REGS.PILOT_BIN_MASK}")

    # Move the pilot in the drain, then in the first cycle after it
    w = case.disable
    move = w + MOVE_DELAY
    after = case.drain_end + 1
    enable_at = after + 2 * STEP
    steps = [
        ("CTRL cleared", [(w, REGS.REG_CTRL, 0)], expect_writes(False)),
        ("move in the drain", [(move, address, moved_word)], expect_writes(True)),
        ("read back in the drain", [(move + STEP, address, None)], expect_reads({address: original})),
        ("move after the drain", [(after, address, moved_word)], expect_writes(False)),
        ("read back after the drain", [(after + STEP, address, None)], expect_reads({address: moved_word})),
    ] + enable_steps(enable_at)
    dut._log.info(f"{what}: CTRL cleared at model cycle {w}, move at {move}, drain ends at {case.drain_end}, "
                  f"move again at {after}, ENABLE set at {enable_at}")
    samples, expected = case.expect(enable_at)
    await case.run(samples, expected, steps)


@cocotb.test()
async def every_table_word_refused_in_drain(dut):
    """Every table word rewritten with every pilot one bin up, from the first access after the disable, the pilots
    again in the middle of the drain, and every word again up to the drain's last cycle, all refused; the same
    rewrite after the drain, then a 12-symbol packet on the new tables, every beat as the model."""
    what = "table rewrite in the drain"
    tables = model_tables()
    later = rewritten_tables(tables)
    case = DrainCase(dut, what, tables, later, "top/drain-tables/rewrite")
    old_words = table_words(tables)
    new_words = table_words(later)
    pilots = {REGS.REG_PILOT(n): new_words[REGS.REG_PILOT(n)] for n in range(tp.air.NUM_PILOTS)}

    # Place the passes early, in the middle and at the end of the drain, and after it
    w = case.disable
    span = STEP * len(new_words)
    early = w + STEP
    middle = w + DRAIN // 2
    late = case.drain_end - span + STEP
    after = case.drain_end + STEP
    enable_at = after + 2 * span
    assert early + 2 * span <= middle and middle + 2 * STEP * len(pilots) <= late, (
        "testbench: the passes in the drain overlap")
    steps = [
        ("CTRL cleared", [(w, REGS.REG_CTRL, 0)], expect_writes(False)),
        ("rewrite early in the drain", writes_from(early, new_words), expect_writes(True)),
        ("read back in the drain", reads_from(early + span, old_words), expect_reads(old_words)),
        ("pilots in the middle of the drain", writes_from(middle, pilots), expect_writes(True)),
        ("pilots read back", reads_from(middle + STEP * len(pilots), pilots), expect_reads(old_words)),
        ("rewrite up to the drain's last cycle", writes_from(late, new_words), expect_writes(True)),
        ("rewrite after the drain", writes_from(after, new_words), expect_writes(False)),
        ("read back after the drain", reads_from(after + span, new_words), expect_reads(new_words)),
    ] + enable_steps(enable_at)
    dut._log.info(f"{what}: CTRL cleared at model cycle {w}, {len(new_words)} words written from {early}, "
                  f"the pilots from {middle}, every word from {late} to {case.drain_end}, again from {after}, "
                  f"ENABLE set at {enable_at}")
    samples, expected = case.expect(enable_at)
    await case.run(samples, expected, steps)
