"""Alignment buffer, framer and packet sequencer tests."""

import bisect
import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from ck_model import framer

NUM_ANT = 4
ROT_DELAY = 12
DEC_LAG = 1400
FREEZE_LEAD = 768
FALL_LEAD = 64
SHORT_SECTION = 1024
DRAIN = 700
SEED = 20261220


def version_of_pair(pidx):
    """NCO version of both samples of a pair. It steps between any two
    neighbouring samples, so that a tag taken from the wrong one shows."""
    return tuple((7 * (2 * pidx + e) // 5) % 16 for e in (0, 1))


def log(message):
    print(f"framer: {message}", flush=True)


class Builder:
    """Cycle-by-cycle stimulus for the harness."""

    def __init__(self, length):
        self.inputs = [framer.Inputs() for _ in range(length)]
        self.pair_cycle = {}
        self.packets = []

    def __len__(self):
        return len(self.inputs)

    def set(self, cycle, **fields):
        for name, value in fields.items():
            setattr(self.inputs[cycle], name, value)

    def fill(self, begin, end, **fields):
        for cycle in range(begin, min(end, len(self.inputs))):
            self.set(cycle, **fields)

    def context(self, begin, cp_long, num_data, ant_mask=0xF):
        self.fill(begin, len(self.inputs), cp_long=cp_long, num_data=num_data, ant_mask=ant_mask)

    def stream(self, begin, valid, first_pidx=0, rot_delay=ROT_DELAY):
        """Number the input pairs on every valid cycle from begin on, and
        repeat them on the derotated stream rot_delay cycles later."""
        self.pair_cycle = {}
        pidx = first_pidx
        for offset, bit in enumerate(valid):
            cycle = begin + offset
            if cycle >= len(self.inputs):
                break
            if bit:
                self.set(cycle, smp_valid=1, smp_pidx=pidx % framer.PIDX_MOD)
                self.pair_cycle[pidx] = cycle
                rot = cycle + rot_delay
                if rot < len(self.inputs):
                    self.set(
                        rot,
                        rot_valid=1,
                        rot_pidx=pidx % framer.PIDX_MOD,
                        rot_ver=version_of_pair(pidx % framer.PIDX_MOD),
                    )
                pidx += 1

    def sample_cycle(self, sample):
        return self.pair_cycle[sample // 2]

    def packet(self, start, ok=True, freeze=True, fall=True, decide=True):
        """Place the detector and timing events of a packet whose LS1 window
        starts at sample start."""
        events = {}
        if freeze:
            events["freeze"] = self.sample_cycle(start - FREEZE_LEAD)
            self.set(events["freeze"], agc_freeze=1)
        if fall:
            events["fall"] = self.sample_cycle(start - FALL_LEAD)
            self.set(events["fall"], fall_valid=1)
        if decide:
            events["decision"] = self.sample_cycle(start + DEC_LAG) + ROT_DELAY
            self.set(events["decision"], dec_valid=1, dec_ok=int(ok), dec_start=start % framer.SIDX_MOD)
        self.packets.append((start, events))
        return events

    def slip(self, cycle, pkt, late, window):
        """Request a slip measured on window - 6, so that it moves window."""
        self.set(cycle, slip_valid=1, slip_pkt=pkt, slip_late=int(late),
                 slip_win=(window - framer.SLIP_DISTANCE) % (1 << 11))

    def words(self):
        for item in self.inputs:
            word = item.rst_n
            word |= item.enable << 1
            word |= item.smp_valid << 2
            word |= item.smp_pidx << 3
            word |= item.rot_valid << 18
            word |= item.rot_pidx << 19
            word |= (item.rot_ver[0] | item.rot_ver[1] << 4) << 34
            word |= item.agc_freeze << 42
            word |= item.false_trig << 43
            word |= item.fall_valid << 44
            word |= item.dec_valid << 45
            word |= item.dec_ok << 46
            word |= item.dec_start << 47
            word |= item.slip_valid << 63
            word |= item.slip_pkt << 64
            word |= item.slip_late << 65
            word |= item.cp_long << 66
            word |= item.num_data << 67
            word |= item.ant_mask << 77
            word |= item.slip_win << 81
            word |= (item.trig_sidx & 1) << 92
            yield f"{word:032x}"


def new_builder(length, reset_cycles=4):
    builder = Builder(length)
    builder.fill(0, reset_cycles, rst_n=0)
    return builder


def continuous(length):
    return [1] * length


def random_valid(length, seed, density=0.6):
    rng = random.Random(seed)
    return [int(rng.random() < density) for _ in range(length)]


def packet_end(start, cp_long, num_data, slips=0, backoff=0):
    """First sample after the last data symbol's body, the testbench's back-off being 0."""
    return start + backoff + 512 + (num_data + 1) * framer.period(cp_long) + slips


def decode_sample(word):
    re = word & 0xFFF
    im = (word >> 12) & 0xFFF
    return (re | (im & 0xF) << 12, (im >> 8) & 0x3)


def parse_output(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            numbers = [int(value) for value in fields[:22]]
            row = {
                "cycle": numbers[0],
                "win_valid": numbers[1],
                "win_first": numbers[2],
                "tag": tuple(numbers[3:9]),
                "pkt_done": numbers[9],
                "pkt_done_pkt": numbers[10],
                "slip_ack": numbers[11],
                "slip_ack_req": (numbers[12], numbers[13], numbers[14]),
                "rearm": numbers[15],
                "agc_release": numbers[16],
                "agc_freeze": numbers[17],
                "seq_abort": numbers[18],
                "stat": numbers[19],
                "state": numbers[20],
                "cur_pkt": numbers[21],
                "levels": int(fields[22], 16),
                "cut": int(fields[23]),
                "cut_data": (int(fields[24]), int(fields[25])),
                "data": [None if "x" in value else int(value, 16) for value in fields[26:]],
            }
            rows.append(row)
    return rows


class RtlResult:
    """Windows and strobes seen at the harness outputs."""

    def __init__(self, rows):
        self.windows = []
        self.pkt_done = []
        self.slip_ack = []
        self.cuts = []
        self.strobes = {name: [] for name in framer.STROBES + framer.GAIN_STROBES}
        self.states = []
        self.cur_pkt = {}
        self.levels = {}
        self.errors = []
        stat_names = ["stat_sync_fail", "stat_false_trig", "stat_detect"]
        current = None
        last_state = None
        for row in rows:
            cycle = row["cycle"]
            if row["state"] != last_state:
                self.states.append((cycle, row["state"]))
                last_state = row["state"]
            self.cur_pkt[cycle] = row["cur_pkt"]
            self.levels[cycle] = row["levels"]
            if row["pkt_done"]:
                self.pkt_done.append((cycle, row["pkt_done_pkt"]))
            if row["slip_ack"]:
                self.slip_ack.append((cycle,) + row["slip_ack_req"])
            for pkt in (0, 1):
                if row["cut"] >> pkt & 1:
                    self.cuts.append((cycle, pkt, row["cut_data"][pkt]))
            for name in ("rearm", "seq_abort"):
                if row[name]:
                    self.strobes[name].append(cycle)
            # The harness reports the gain strobes one line after their cycle
            for name in ("agc_freeze", "agc_release"):
                if row[name]:
                    self.strobes[name].append(cycle - 1)
            for bit, name in enumerate(stat_names):
                if row["stat"] >> bit & 1:
                    self.strobes[name].append(cycle)
            if row["win_first"]:
                current = {"first": cycle, "tag": row["tag"], "data": [], "last_cycle": cycle - 1}
                self.windows.append(current)
            if row["win_valid"]:
                if current is None:
                    self.errors.append(f"win_valid without a window at cycle {cycle}")
                    continue
                if cycle != current["last_cycle"] + 1:
                    self.errors.append(f"gap inside the window at {current['first']}")
                if row["tag"] != current["tag"]:
                    self.errors.append(f"tag changed inside the window at {current['first']}")
                current["last_cycle"] = cycle
                current["data"].append(row["data"])


def compare(name, expected, actual):
    """Compare model and harness results and return the failures."""
    failures = list(actual.errors)
    if len(expected.windows) != len(actual.windows):
        failures.append(
            f"{len(actual.windows)} windows, expected {len(expected.windows)}: "
            f"first cycles {[w['first'] for w in actual.windows]} "
            f"against {[w.first for w in expected.windows]}"
        )
    for number, (model, rtl) in enumerate(zip(expected.windows, actual.windows)):
        where = f"window {number} (model start {model.start})"
        if model.first != rtl["first"]:
            failures.append(f"{where}: win_first at {rtl['first']}, expected {model.first}")
        if model.tag() != rtl["tag"]:
            failures.append(f"{where}: tag {rtl['tag']}, expected {model.tag()}")
        if len(rtl["data"]) != model.length:
            failures.append(f"{where}: {len(rtl['data'])} cycles, expected {model.length}")
            continue
        for i, words in enumerate(rtl["data"]):
            for antenna, word in enumerate(words):
                if word is None:
                    failures.append(f"{where}: cycle {i} antenna {antenna} is unknown")
                    break
                got = [decode_sample(word >> (24 * e)) for e in (0, 1)]
                want = framer.expected_pair(model.start, i, antenna)
                if got != want:
                    failures.append(f"{where}: cycle {i} antenna {antenna} holds {got}, expected {want}")
                    break
            if failures and failures[-1].startswith(where + ": cycle"):
                break
    if expected.pkt_done != actual.pkt_done:
        failures.append(f"pkt_done {actual.pkt_done}, expected {expected.pkt_done}")
    if expected.slip_ack != actual.slip_ack:
        failures.append(f"slip_ack {actual.slip_ack}, expected {expected.slip_ack}")
    if not hasattr(expected, "cuts"):
        failures.append("the model reports no cut packets")
    elif expected.cuts != actual.cuts:
        failures.append(f"cuts {actual.cuts}, expected {expected.cuts}")
    for strobe in framer.STROBES + framer.GAIN_STROBES:
        if expected.strobes[strobe] != actual.strobes[strobe]:
            failures.append(
                f"{strobe} at {actual.strobes[strobe]}, expected {expected.strobes[strobe]}"
            )
    if expected.states != actual.states:
        failures.append(f"states {actual.states}, expected {expected.states}")
    for cycle, value in actual.cur_pkt.items():
        if cycle < len(expected.cur_pkt) and expected.cur_pkt[cycle] != value:
            failures.append(f"cur_pkt {value} at {cycle}, expected {expected.cur_pkt[cycle]}")
            break
    for cycle, value in actual.levels.items():
        if cycle < len(expected.levels) and expected.levels[cycle] != value:
            failures.append(
                f"arm and antenna mask {value:#x} at {cycle}, expected {expected.levels[cycle]:#x}"
            )
            break
    return failures


async def run_scenario(dut, name, builder):
    """Play a stimulus, model it, and return both results after checking."""
    build_dir = Path(os.environ["CK_BUILD_DIR"])
    stim_path = build_dir / "stim.hex"
    stim_path.write_text("\n".join(builder.words()) + "\n")
    log(f"{name}: playing {len(builder)} cycles")
    dut.num_cycles.value = len(builder)
    dut.start.value = 1
    await RisingEdge(dut.done)
    dut.start.value = 0
    await FallingEdge(dut.done)

    actual = RtlResult(parse_output(build_dir / "out.txt"))
    expected = framer.Model(version_of_pair).run(builder.inputs)
    failures = compare(name, expected, actual)
    for failure in failures[:12]:
        log(f"{name}: FAIL {failure}")
    assert not failures, f"{name}: {len(failures)} mismatches"
    log(
        f"{name}: {len(actual.windows)} windows, {len(actual.pkt_done)} packet ends, "
        f"{sum(len(v) for v in actual.strobes.values())} strobes match the model"
    )
    return expected, actual


async def start_clock(dut):
    dut.start.value = 0
    dut.num_cycles.value = 0
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await RisingEdge(dut.clk)


def window_keys(result):
    """Tags and contents of windows, independent of their timing."""
    return [(window["tag"], window["data"]) for window in result.windows]


def single_packet(length, start, cp_long, num_data, valid, stop_after_packet=False):
    builder = new_builder(length)
    builder.context(0, cp_long, num_data)
    if stop_after_packet:
        end = packet_end(start, cp_long, num_data)
        pairs_needed = (end - 1) // 2 + 1
        kept = []
        count = 0
        for bit in valid:
            if count >= pairs_needed:
                kept.append(0)
                continue
            kept.append(bit)
            count += bit
        valid = kept
    builder.stream(4, valid)
    builder.packet(start)
    return builder


def check_packet_windows(name, actual, start, cp_long, num_data, pkt=0, slips=None):
    """Check the window grid from first principles: start + k P plus slips."""
    slips = slips or {}
    windows = [w for w in actual.windows if w["tag"][0] == pkt]
    assert len(windows) == num_data + 2, f"{name}: {len(windows)} windows for packet {pkt}"
    offset = 0
    for k, window in enumerate(windows):
        offset += slips.get(k, 0)
        first = decode_sample(window["data"][0][0])[0]
        want = (start + k * framer.period(cp_long) + offset) % framer.SIDX_MOD
        assert first == want, f"{name}: window {k} starts at {first}, expected {want}"
        kind = min(k, 2)
        assert window["tag"][1] == kind, f"{name}: window {k} kind {window['tag'][1]}"
        assert window["tag"][3] == int(k == num_data + 1), f"{name}: window {k} last flag"
        assert window["tag"][4] == int(k in slips), f"{name}: window {k} slip flag"


@cocotb.test()
async def test_even_start_cp64(dut):
    """Even LS1 start, CP 64, continuous input."""
    await start_clock(dut)
    start, cp_long, num_data = 1800, 0, 4
    builder = single_packet(6000, start, cp_long, num_data, continuous(6000))
    _, actual = await run_scenario(dut, "even start CP 64", builder)
    check_packet_windows("even start CP 64", actual, start, cp_long, num_data)


@cocotb.test()
async def test_odd_start_cp128(dut):
    """Odd LS1 start, CP 128, continuous input."""
    await start_clock(dut)
    start, cp_long, num_data = 2001, 1, 3
    builder = single_packet(6000, start, cp_long, num_data, continuous(6000))
    _, actual = await run_scenario(dut, "odd start CP 128", builder)
    check_packet_windows("odd start CP 128", actual, start, cp_long, num_data)


@cocotb.test()
async def test_input_gaps(dut):
    """Random input valid gives the same windows as a continuous input."""
    await start_clock(dut)
    for start, cp_long, num_data in ((1800, 0, 4), (2001, 1, 3)):
        name = f"start {start} CP {64 << cp_long}"
        steady = single_packet(6000, start, cp_long, num_data, continuous(6000))
        _, steady_result = await run_scenario(dut, f"{name} continuous", steady)
        gappy = single_packet(10000, start, cp_long, num_data, random_valid(10000, SEED + start))
        _, gappy_result = await run_scenario(dut, f"{name} random valid", gappy)
        assert window_keys(steady_result) == window_keys(gappy_result), (
            f"{name}: windows differ between continuous and gapped input"
        )
        log(f"{name}: {len(gappy_result.windows)} windows identical with input gaps")


@cocotb.test()
async def test_valid_low_after_packet(dut):
    """A packet followed by input valid held low still delivers every window."""
    await start_clock(dut)
    for start, cp_long, num_data in ((1800, 0, 1), (1801, 1, 3), (1800, 0, 6)):
        name = f"valid low after packet, CP {64 << cp_long}, {num_data} data"
        builder = single_packet(
            7000, start, cp_long, num_data, continuous(7000), stop_after_packet=True
        )
        _, actual = await run_scenario(dut, name, builder)
        check_packet_windows(name, actual, start, cp_long, num_data)
        assert actual.pkt_done, f"{name}: no pkt_done"


@cocotb.test()
async def test_slips(dut):
    """Slips both ways move the sixth window after the one they were measured on, whenever they arrive."""
    await start_clock(dut)
    length = 8000
    start, cp_long, num_data = 1800, 0, 12
    base = single_packet(length, start, cp_long, num_data, continuous(length))
    plan = framer.Model(version_of_pair).run(base.inputs)
    issue = plan.issue_cycles
    assert len(issue) == num_data + 2

    builder = single_packet(length, start, cp_long, num_data, continuous(length))
    # Late slip measured on window 2, in the middle of window 3
    builder.slip(issue[3] + 100, 0, True, 8)
    # Early slip measured on window 3, in the issue cycle of window 8
    builder.slip(issue[8], 0, False, 9)
    # Late slip for the very next window, well before its issue
    builder.slip(issue[9] + 30, 0, True, 10)
    # Slip whose window lies past the packet's last
    builder.slip(issue[10] + 10, 0, True, num_data + 2)
    # Slip for a packet bit that never had a decision
    builder.slip(issue[2] + 10, 1, True, 8)
    expected, actual = await run_scenario(dut, "slips", builder)
    check_packet_windows(
        "slips", actual, start, cp_long, num_data, slips={8: 1, 9: -1, 10: 1}
    )
    assert len(actual.slip_ack) == 3, f"slips: {len(actual.slip_ack)} acknowledged, expected 3"
    assert [ack[3] for ack in actual.slip_ack] == [8, 9, 10], f"slips: acknowledged {actual.slip_ack}"
    log("slips: out-of-packet and unknown-packet requests discarded")

    # A slip for the packet's last window is accepted and moves it
    builder = single_packet(length, start, cp_long, num_data, continuous(length))
    builder.slip(issue[8] + 100, 0, False, num_data + 1)
    expected, actual = await run_scenario(dut, "slip of the last window", builder)
    check_packet_windows("slip of the last window", actual, start, cp_long, num_data,
                         slips={num_data + 1: -1})
    assert len(actual.slip_ack) == 1, "slip of the last window: request not accepted"

    # A request in the cycle before an issue delays that issue by one cycle
    builder = single_packet(length, start, cp_long, num_data, continuous(length))
    builder.slip(issue[5] - 1, 0, False, 8)
    expected, actual = await run_scenario(dut, "slip before an issue", builder)
    check_packet_windows("slip before an issue", actual, start, cp_long, num_data, slips={8: -1})
    assert actual.windows[5]["first"] == issue[5] + framer.ISSUE_TO_FIRST + 1, (
        "slip before an issue: issue not held for a cycle"
    )


@cocotb.test()
async def test_slip_just_before_issue(dut):
    """A slip for the next window, accepted two cycles before that window is due, keeps its issue cycle."""
    await start_clock(dut)
    length = 8000
    start, cp_long, num_data = 1800, 0, 8
    base = single_packet(length, start, cp_long, num_data, continuous(length))
    plan = framer.Model(version_of_pair).run(base.inputs)
    issue = plan.issue_cycles
    target = 7
    failures = []
    for late in (False, True):
        name = f"{'late' if late else 'early'} slip two cycles before its window"
        builder = single_packet(length, start, cp_long, num_data, continuous(length))
        builder.slip(issue[target] - 2, 0, late, target)
        log(f"{name}: slip in cycle {issue[target] - 2}, window {target} due in cycle {issue[target]}")
        try:
            _, actual = await run_scenario(dut, name, builder)
            check_packet_windows(name, actual, start, cp_long, num_data, slips={target: 1 if late else -1})
            first = actual.windows[target]["first"]
            assert first == issue[target] + framer.ISSUE_TO_FIRST, (
                f"{name}: win_first at {first}, expected {issue[target] + framer.ISSUE_TO_FIRST}"
            )
        except AssertionError as error:
            failures.append(str(error))
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_slip_at_the_packet_end(dut):
    """A slip answered as the final bound passes is left out of the packet end, one answered a cycle earlier counts."""
    await start_clock(dut)
    length = 7000
    start, cp_long, num_data = 1800, 0, 4
    base = single_packet(length, start, cp_long, num_data, continuous(length))
    plan = framer.Model(version_of_pair).run(base.inputs)
    end = packet_end(start, cp_long, num_data)
    final = base.sample_cycle(end - 1) + 1
    assert plan.strobes["rearm"] == [final + 1] and plan.issue_cycles[-1] > final
    failures = []
    for lead, late in ((1, True), (2, True), (2, False)):
        name = f"{'late' if late else 'early'} slip answered {lead - 1} cycles before the final bound"
        counted = 1 if late else -1
        if lead == 1:
            counted = 0
        want = base.sample_cycle(end + counted - 1) + 2
        builder = single_packet(length, start, cp_long, num_data, continuous(length))
        builder.slip(final - lead, 0, late, num_data + 1)
        log(f"{name}: slip in cycle {final - lead}, rearm expected in cycle {want}")
        try:
            _, actual = await run_scenario(dut, name, builder)
            check_packet_windows(name, actual, start, cp_long, num_data, slips={num_data + 1: 1 if late else -1})
            assert actual.strobes["rearm"] == [want], f"{name}: rearm at {actual.strobes['rearm']}, expected {want}"
        except AssertionError as error:
            failures.append(str(error))
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_sync_failure(dut):
    """A failed decision discards the packet and the next one is received."""
    await start_clock(dut)
    builder = new_builder(9000)
    builder.context(0, 0, 2)
    builder.stream(4, continuous(9000))
    builder.packet(1800, ok=False)
    second = 1800 + 2600
    builder.packet(second)
    expected, actual = await run_scenario(dut, "sync failure", builder)
    assert actual.strobes["stat_sync_fail"], "sync failure: no strobe"
    check_packet_windows("sync failure", actual, second, 0, 2, pkt=0)
    assert len(actual.windows) == 4, "sync failure: windows of the failed packet were issued"


@cocotb.test()
async def test_back_to_back(dut):
    """Back-to-back packets with different CP and symbol counts use their own
    contexts, with a slip in the first packet's last symbols."""
    await start_clock(dut)
    length = 7000
    first, first_cp, first_n = 1800, 0, 5
    end = packet_end(first, first_cp, first_n)
    second, second_cp, second_n = end + SHORT_SECTION, 1, 2

    def build():
        builder = new_builder(length)
        builder.context(0, first_cp, first_n)
        builder.stream(4, continuous(length))
        events = builder.packet(first)
        builder.context(events["freeze"] + 1, second_cp, second_n, ant_mask=0x5)
        builder.packet(second)
        return builder

    plan = framer.Model(version_of_pair).run(build().inputs)
    builder = build()
    # Late slip for the first packet while the second one is in acquisition
    builder.slip(plan.issue_cycles[5] + 50, 0, True, 6)
    expected, actual = await run_scenario(dut, "back to back", builder)
    check_packet_windows("back to back", actual, first, first_cp, first_n, pkt=0, slips={6: 1})
    check_packet_windows("back to back", actual, second, second_cp, second_n, pkt=1)
    rearm = actual.strobes["rearm"][0]
    freeze_second = builder.packets[1][1]["freeze"]
    assert rearm < freeze_second, "back to back: second trigger before the re-arm"
    log("back to back: each packet used its own CP and symbol count")


@cocotb.test()
async def test_reset_mid_packet(dut):
    """Reset in the middle of a packet, then traffic from the first cycle."""
    await start_clock(dut)
    length = 11000
    start, cp_long, num_data = 1800, 0, 4
    base = single_packet(length, start, cp_long, num_data, continuous(length))
    plan = framer.Model(version_of_pair).run(base.inputs)
    reset_at = plan.issue_cycles[3] + 120

    builder = new_builder(length)
    builder.context(0, cp_long, num_data)
    builder.stream(4, continuous(reset_at - 4))
    builder.packet(start)
    builder.fill(reset_at, reset_at + 3, rst_n=0)
    resume = reset_at + 3
    # Clear the stimulus of the first stream after the reset
    builder.fill(resume, length, smp_valid=0, rot_valid=0)
    builder.stream(resume, continuous(length - resume), rot_delay=0)
    builder.slip(resume, 0, True, 6)
    second = 1801
    builder.packet(second)
    expected, actual = await run_scenario(dut, "reset mid packet", builder)
    after = [w for w in actual.windows if w["first"] > reset_at]
    before = [w for w in actual.windows if w["first"] < reset_at]
    assert len(before) == 4, f"reset mid packet: {len(before)} windows before reset"
    assert len(after) == num_data + 2, f"reset mid packet: {len(after)} windows after reset"
    assert not actual.slip_ack, "reset mid packet: slip in the first cycle was accepted"


@cocotb.test()
async def test_enable_clear(dut):
    """Enable cleared in run, acquisition and search, with release strobes."""
    await start_clock(dut)
    length = 10000
    builder = new_builder(length)
    builder.context(0, 0, 4)
    builder.stream(4, continuous(length))
    start = 1800
    events = builder.packet(start)
    base = framer.Model(version_of_pair).run(builder.inputs)
    clear_run = base.issue_cycles[2] + 40
    builder.fill(clear_run, clear_run + 5, enable=0)

    # Acquisition: freeze, then enable cleared before the fall
    second = start + 4000
    builder.packet(second, fall=False, decide=False)
    clear_acq = builder.sample_cycle(second - 300)
    builder.fill(clear_acq, clear_acq + 3, enable=0)

    # Acquisition: enable cleared with a false trigger in the same cycle
    third = second + 2000
    builder.packet(third, fall=False, decide=False)
    clear_false = builder.sample_cycle(third - 300)
    builder.set(clear_false, false_trig=1)
    builder.fill(clear_false, clear_false + 3, enable=0)

    # Search: enable cleared with and without a trigger in that cycle
    clear_search = builder.sample_cycle(third + 1000)
    builder.fill(clear_search, clear_search + 3, enable=0)
    clear_freeze = builder.sample_cycle(third + 2000)
    builder.set(clear_freeze, agc_freeze=1)
    builder.fill(clear_freeze, clear_freeze + 3, enable=0)

    # A packet after all that is received normally
    last = third + 4000
    builder.packet(last)
    expected, actual = await run_scenario(dut, "enable clear", builder)

    release = actual.strobes["agc_release"]
    abort = actual.strobes["seq_abort"]
    assert clear_run + 1 in release and clear_run + 1 in abort, "enable clear: run"
    assert clear_acq + 1 in release, "enable clear: acquisition"
    assert clear_false + 1 not in release, "enable clear: released twice with a false trigger"
    assert clear_search + 1 in abort and clear_search + 1 not in release, "enable clear: search"
    assert clear_freeze + 1 in release, "enable clear: trigger in the same cycle"
    cut = [w for w in actual.windows if w["tag"][0] == 0 and w["first"] < clear_run + 300]
    assert len(cut) == 3, f"enable clear: {len(cut)} windows of the aborted packet"
    last_decision = builder.packets[-1][1]["decision"]
    assert actual.pkt_done and actual.pkt_done[-1][0] > last_decision, (
        "enable clear: last packet not delivered"
    )
    log("enable clear: release and abort strobes as specified")

    # Abort in the cycle in which a window would be issued
    builder = single_packet(6000, start, 0, 4, continuous(6000))
    plan = framer.Model(version_of_pair).run(builder.inputs)
    builder.fill(plan.issue_cycles[3] - 1, plan.issue_cycles[3] + 2, enable=0)
    expected, actual = await run_scenario(dut, "abort at an issue", builder)
    assert len(actual.windows) == 3, f"abort at an issue: {len(actual.windows)} windows"


@cocotb.test()
async def test_false_trigger_and_release(dut):
    """False trigger then a real packet, and the release when its last sample
    has entered, with a slip counted in the packet end."""
    await start_clock(dut)
    length = 9000
    start, cp_long, num_data = 2600, 1, 8

    def build():
        builder = new_builder(length)
        builder.context(0, cp_long, num_data)
        builder.stream(4, continuous(length))
        trigger = builder.sample_cycle(500)
        builder.set(trigger, agc_freeze=1)
        builder.set(trigger + 200, false_trig=1)
        builder.packet(start)
        return builder

    plan = framer.Model(version_of_pair).run(build().inputs)
    builder = build()
    builder.slip(plan.issue_cycles[2] + 20, 0, True, 6)
    expected, actual = await run_scenario(dut, "false trigger and release", builder)
    assert len(actual.strobes["stat_false_trig"]) == 1, "false trigger not counted"
    assert len(actual.strobes["stat_detect"]) == 2, "detections not counted"

    # Re-arm two cycles after the sample cycle carrying sample R - 1
    end = packet_end(start, cp_long, num_data, slips=1)
    want = builder.sample_cycle(end - 1) + 2
    assert actual.strobes["rearm"] == [want], f"rearm at {actual.strobes['rearm']}, expected {want}"
    assert want in actual.strobes["agc_release"], "no release at the packet end"
    check_packet_windows("false trigger", actual, start, cp_long, num_data, slips={6: 1})


@cocotb.test()
async def test_false_trigger_in_trigger_pair(dut):
    """A trigger and its false trigger in one pair, then a real packet."""
    await start_clock(dut)
    length = 9000
    start, cp_long, num_data = 2600, 1, 8
    builder = new_builder(length)
    builder.context(0, cp_long, num_data)
    builder.stream(4, continuous(length))
    trigger = builder.sample_cycle(500)
    builder.set(trigger, agc_freeze=1, false_trig=1)
    builder.packet(start)
    expected, actual = await run_scenario(dut, "false trigger in the trigger pair", builder)

    # Count both and release one cycle after the freeze
    model = expected.strobes
    assert model["stat_false_trig"] == [trigger + 1], f"model counts false triggers at {model['stat_false_trig']}"
    assert len(model["stat_detect"]) == 2, f"model counts {len(model['stat_detect'])} detections"
    assert trigger + 1 in model["agc_release"], "model gives no release after the abandoned trigger"
    assert trigger not in model["agc_release"], "model releases in the freeze cycle"
    for name in ("stat_false_trig", "stat_detect", "agc_release", "rearm"):
        assert actual.strobes[name] == model[name], f"{name} at {actual.strobes[name]}, expected {model[name]}"
    check_packet_windows("false trigger in the trigger pair", actual, start, cp_long, num_data)


def states_between(actual, begin, end):
    """States entered in cycles begin to end."""
    return [state for cycle, state in actual.states if begin <= cycle <= end]


@cocotb.test()
async def test_trigger_pair_then_trigger(dut):
    """A trigger with its own false trigger, then a new trigger in the next pair: the owed release
    is dropped, the gain stays frozen and the new trigger's acquisition runs to the packet end."""
    await start_clock(dut)
    length = 9000
    start, cp_long, num_data = 2600, 1, 4
    builder = new_builder(length)
    builder.context(0, cp_long, num_data)
    builder.stream(4, continuous(length))
    trigger = builder.packet(start)["freeze"]
    builder.set(trigger - 1, agc_freeze=1, false_trig=1)
    name = "trigger pair then trigger"
    log(f"{name}: pair in cycle {trigger - 1}, new trigger in cycle {trigger}")
    _, actual = await run_scenario(dut, name, builder)

    rearm = actual.strobes["rearm"]
    assert actual.strobes["agc_freeze"] == [trigger - 1], f"{name}: freezes at {actual.strobes['agc_freeze']}"
    assert len(rearm) == 1 and actual.strobes["agc_release"] == rearm, (
        f"{name}: releases at {actual.strobes['agc_release']}, rearm at {rearm}")
    assert actual.strobes["stat_detect"] == [trigger, trigger + 1], f"{name}: detections {actual.strobes['stat_detect']}"
    assert actual.strobes["stat_false_trig"] == [trigger], f"{name}: false triggers {actual.strobes['stat_false_trig']}"
    assert (trigger + 1, framer.ACQ) in actual.states, f"{name}: no acquisition after the new trigger"
    check_packet_windows(name, actual, start, cp_long, num_data)
    log(f"{name}: one freeze, one release at the packet end")


@cocotb.test()
async def test_false_then_trigger_in_acquisition(dut):
    """A false trigger followed by a new trigger in one pair during acquisition: no strobe, both counted,
    the new trigger's settings are taken into the same packet bit, and the packet is received."""
    await start_clock(dut)
    length = 9000
    start, cp_long, num_data = 2600, 1, 5
    builder = new_builder(length)
    builder.context(0, 0, 2)
    builder.stream(4, continuous(length))
    first = builder.sample_cycle(start - 768 - 600)
    builder.set(first, agc_freeze=1)
    builder.context(first + 1, cp_long, num_data, ant_mask=0x6)
    events = builder.packet(start)
    pair = events["freeze"]
    builder.set(pair, false_trig=1, trig_sidx=1)
    name = "false then trigger in acquisition"
    log(f"{name}: first trigger in cycle {first}, pair in cycle {pair}")
    _, actual = await run_scenario(dut, name, builder)

    rearm = actual.strobes["rearm"]
    assert actual.strobes["agc_freeze"] == [first], f"{name}: freezes at {actual.strobes['agc_freeze']}"
    assert len(rearm) == 1 and actual.strobes["agc_release"] == rearm, (
        f"{name}: releases at {actual.strobes['agc_release']}, rearm at {rearm}")
    assert actual.strobes["stat_detect"] == [first + 1, pair + 1], f"{name}: detections {actual.strobes['stat_detect']}"
    assert actual.strobes["stat_false_trig"] == [pair + 1], f"{name}: false triggers {actual.strobes['stat_false_trig']}"
    entered = states_between(actual, first + 1, events["fall"] + 1)
    assert entered == [framer.ACQ, framer.FINE], f"{name}: states {entered} between the trigger and the fall"
    check_packet_windows(name, actual, start, cp_long, num_data)
    log(f"{name}: acquisition kept, {num_data} data windows from the new settings")


@cocotb.test()
async def test_trigger_pairs_in_a_row(dut):
    """Consecutive pairs that each hold a trigger and its own false trigger give one freeze and one release
    after the last of them, or no release when a new trigger follows them."""
    await start_clock(dut)
    length = 9000
    start, cp_long, num_data = 2600, 0, 3
    builder = new_builder(length)
    builder.context(0, cp_long, num_data)
    builder.stream(4, continuous(length))
    burst = builder.sample_cycle(400)
    for k in range(3):
        builder.set(burst + k, agc_freeze=1, false_trig=1)
    trigger = builder.packet(start)["freeze"]
    for k in (1, 2):
        builder.set(trigger - k, agc_freeze=1, false_trig=1)
    name = "trigger pairs in a row"
    log(f"{name}: three pairs from cycle {burst}, two pairs before the trigger in cycle {trigger}")
    _, actual = await run_scenario(dut, name, builder)

    rearm = actual.strobes["rearm"]
    assert actual.strobes["agc_freeze"] == [burst, trigger - 2], f"{name}: freezes at {actual.strobes['agc_freeze']}"
    assert actual.strobes["agc_release"] == [burst + 3] + rearm, (
        f"{name}: releases at {actual.strobes['agc_release']}, rearm at {rearm}")
    want = [burst + 1, burst + 2, burst + 3, trigger - 1, trigger]
    assert actual.strobes["stat_false_trig"] == want, f"{name}: false triggers {actual.strobes['stat_false_trig']}"
    assert actual.strobes["stat_detect"] == want + [trigger + 1], f"{name}: detections {actual.strobes['stat_detect']}"
    assert states_between(actual, burst, trigger) == [], f"{name}: state changed before the trigger"
    check_packet_windows(name, actual, start, cp_long, num_data)
    log(f"{name}: one freeze and one release for each run of pairs")


@cocotb.test()
async def test_trigger_pairs_with_enable_clear(dut):
    """Trigger pairs and the false-then-trigger pair of acquisition meet enable cleared: the owed release
    comes in the cycle after the sequencer goes idle, and events with enable low are not counted."""
    await start_clock(dut)
    length = 9000
    start, cp_long, num_data = 4600, 0, 4
    builder = new_builder(length)
    builder.context(0, cp_long, num_data)
    builder.stream(4, continuous(length))
    spacing = 200
    first = builder.sample_cycle(200)
    cases = []

    # Enable low in the cycle after a trigger pair
    at = first
    builder.set(at, agc_freeze=1, false_trig=1)
    builder.fill(at + 1, at + 4, enable=0)
    cases.append(("enable low after a pair", at, at + 1, [at + 1], [at + 1]))

    # Enable low in the cycle of a trigger pair
    at += spacing
    builder.set(at, agc_freeze=1, false_trig=1)
    builder.fill(at, at + 3, enable=0)
    cases.append(("enable low with a pair", at, at + 1, [], []))

    # A trigger follows the pair in the first cycle with enable low
    at += spacing
    builder.set(at, agc_freeze=1, false_trig=1)
    builder.set(at + 1, agc_freeze=1)
    builder.fill(at + 1, at + 4, enable=0)
    cases.append(("trigger after a pair, enable low", at, at + 2, [at + 1], [at + 1]))

    # A second pair follows the first in the first cycle with enable low
    at += spacing
    builder.set(at, agc_freeze=1, false_trig=1)
    builder.set(at + 1, agc_freeze=1, false_trig=1)
    builder.fill(at + 1, at + 4, enable=0)
    cases.append(("two pairs, enable low at the second", at, at + 2, [at + 1], [at + 1]))

    # The false-then-trigger pair of acquisition in the first cycle with enable low
    at += spacing
    builder.set(at, agc_freeze=1)
    pair = at + spacing
    builder.set(pair, agc_freeze=1, false_trig=1, trig_sidx=1)
    builder.fill(pair, pair + 3, enable=0)
    cases.append(("false then trigger in acquisition, enable low", at, pair + 1, [at + 1], []))

    # A packet after all that is received normally
    trigger = builder.packet(start)["freeze"]
    assert trigger > pair + 2 * spacing
    name = "trigger pairs with enable clear"
    _, actual = await run_scenario(dut, name, builder)

    failures = []
    for what, freeze, release, detect, false in cases:
        window = range(freeze, release + spacing // 2)
        got = {key: [c for c in actual.strobes[key] if c in window]
               for key in ("agc_freeze", "agc_release", "stat_detect", "stat_false_trig")}
        want = {"agc_freeze": [freeze], "agc_release": [release], "stat_detect": detect, "stat_false_trig": false}
        if got != want:
            failures.append(f"{what}: {got}, expected {want}")
        else:
            log(f"{name}: {what}: freeze in cycle {freeze}, release in cycle {release}")
    assert not failures, "; ".join(failures)
    assert actual.strobes["agc_freeze"][-1] == trigger, f"{name}: last packet not frozen"
    check_packet_windows(name, actual, start, cp_long, num_data)


@cocotb.test()
async def test_short_packet(dut):
    """Packets that end before their decision: the re-arm catches up."""
    await start_clock(dut)
    for start, cp_long, num_data in ((1800, 0, 0), (1801, 1, 0)):
        name = f"short packet, CP {64 << cp_long}, {num_data} data"
        builder = single_packet(5000, start, cp_long, num_data, continuous(5000))
        _, actual = await run_scenario(dut, name, builder)
        check_packet_windows(name, actual, start, cp_long, num_data)
        decision = builder.packets[0][1]["decision"]
        rearm = actual.strobes["rearm"]
        assert len(rearm) == 1 and decision < rearm[0] <= decision + num_data + 3, (
            f"{name}: rearm at {rearm}, decision at {decision}"
        )


@cocotb.test()
async def test_random_packets(dut):
    """Seeded random packets, input gaps and slips, checked against the model."""
    await start_clock(dut)
    rng = random.Random(SEED)
    plans = []
    start = 1800 + rng.randrange(2)
    for _ in range(6):
        cp_long = rng.randrange(2)
        num_data = rng.randrange(12)
        plans.append((start, cp_long, num_data))
        end = max(packet_end(start, cp_long, num_data), start + DEC_LAG)
        start = end + SHORT_SECTION + rng.randrange(400)
    samples = plans[-1][0] + packet_end(0, 1, 9) + 2 * DRAIN + 9 * 640
    length = int(samples / 2 / 0.8) + 4000
    builder = new_builder(length)
    builder.stream(4, random_valid(length, SEED + 1, density=0.8))
    for number, (start, cp_long, num_data) in enumerate(plans):
        if number == 0:
            builder.context(0, cp_long, num_data, ant_mask=rng.randrange(1, 16))
        events = builder.packet(start)
        if number + 1 < len(plans):
            _, next_cp, next_n = plans[number + 1]
            builder.context(events["freeze"] + 1, next_cp, next_n, ant_mask=rng.randrange(1, 16))

    # Request slips inside each packet's window, past its last one and for the other bit
    plan = framer.Model(version_of_pair).run(builder.inputs)
    first = 0
    for number, (start, cp_long, num_data) in enumerate(plans):
        issue = plan.issue_cycles[first:first + num_data + 2]
        first += num_data + 2
        bit = number % 2
        if num_data + 2 > framer.SLIP_DISTANCE:
            measured = rng.randrange(num_data + 2 - framer.SLIP_DISTANCE)
            cycle = rng.randrange(issue[measured] + 1, issue[measured + 4])
            builder.slip(cycle, bit, rng.randrange(2), measured + framer.SLIP_DISTANCE)
        if rng.randrange(2):
            builder.slip(issue[-1] - 5, bit, rng.randrange(2), num_data + 2)
        if rng.randrange(2):
            builder.slip(issue[0] + 3, 1 - bit, rng.randrange(2), 6)
    expected, actual = await run_scenario(dut, "random packets", builder)
    total = sum(num_data + 2 for _, _, num_data in plans)
    assert len(actual.windows) == total, f"random packets: {len(actual.windows)} windows of {total}"
    bits = [window["tag"][0] for window in actual.windows if window["tag"][1] == framer.KIND_LS1]
    assert bits == [number % 2 for number in range(len(plans))], f"random packets: packet bits {bits}"
    log(f"random packets: {len(plans)} packets, {len(actual.slip_ack)} slips accepted")


@cocotb.test()
async def test_slip_with_abort(dut):
    """A slip request in the cycle of seq_abort is discarded: no acknowledgement, no window moves."""
    await start_clock(dut)
    length = 13500
    start, cp_long, num_data = 1800, 0, 12
    second = start + 5000
    third = packet_end(second, cp_long, num_data) + SHORT_SECTION + 200
    base = single_packet(length, start, cp_long, num_data, continuous(length))
    plan = framer.Model(version_of_pair).run(base.inputs)
    issue = plan.issue_cycles
    failures = []
    for late in (False, True):
        name = f"{'late' if late else 'early'} slip in the abort cycle"

        # Clear enable after window 4, request a slip of window 9 while seq_abort is high
        clear = issue[4] + 40
        builder = single_packet(length, start, cp_long, num_data, continuous(length))
        builder.fill(clear, clear + 5, enable=0)
        builder.slip(clear + 1, 0, late, 9)

        # Receive one packet on each bit afterwards, with no slip of their own
        builder.packet(second)
        builder.packet(third)
        log(f"{name}: enable cleared in cycle {clear}, slip in cycle {clear + 1}")
        try:
            expected, actual = await run_scenario(dut, name, builder)
            assert clear + 1 in expected.strobes["seq_abort"], f"{name}: the model has no abort in cycle {clear + 1}"
            assert not expected.slip_ack, f"{name}: the model acknowledged {expected.slip_ack}"
            assert actual.strobes["seq_abort"][:1] == [clear + 1], (
                f"{name}: seq_abort at {actual.strobes['seq_abort']}, expected cycle {clear + 1}")
            assert not actual.slip_ack, f"{name}: slip acknowledged {actual.slip_ack}"
            aborted = [w for w in actual.windows if w["first"] < clear + 300]
            assert len(aborted) == 5, f"{name}: {len(aborted)} windows of the aborted packet, expected 5"
            assert not any(w["tag"][4] for w in actual.windows), f"{name}: a window carries the slip flag"
            check_packet_windows(name, actual, second, cp_long, num_data, pkt=1)
            later = [w for w in actual.windows if w["first"] > clear + 300 and w["tag"][0] == 0]
            assert len(later) == num_data + 2, f"{name}: {len(later)} windows of the packet after the abort"
            for k, window in enumerate(later):
                first = decode_sample(window["data"][0][0])[0]
                want = (third + k * framer.period(cp_long)) % framer.SIDX_MOD
                assert first == want, f"{name}: window {k} of the last packet starts at {first}, expected {want}"
            log(f"{name}: discarded, {len(actual.windows)} windows on the unmoved grid")
        except AssertionError as error:
            failures.append(str(error))
    assert not failures, "; ".join(failures)


# Alignment buffer overrun
CUT_LEAD = 1021
OVERRUN_LENGTH = 6000
OVERRUN_DATA = 8
OVERRUN_CUT_WINDOW = 6


def write_progress(builder, cycle):
    """wr_next_pidx in a cycle: the pairs written on the derotated stream before it."""
    writes = sorted(pair_cycle + ROT_DELAY for pair_cycle in builder.pair_cycle.values())
    return bisect.bisect_left(writes, cycle)


def overrun_packet(start, decision_lead, cp_long=0, num_data=OVERRUN_DATA, length=OVERRUN_LENGTH):
    """A packet whose decision arrives when its LS1 window's first pair is decision_lead pairs
    behind the write side, on a continuous input, so that every window waits at the same lead."""
    builder = new_builder(length)
    builder.context(0, cp_long, num_data)
    builder.stream(4, continuous(length))
    builder.packet(start, decide=False)
    writes = sorted(pair_cycle + ROT_DELAY for pair_cycle in builder.pair_cycle.values())
    decision = writes[start // 2 + decision_lead - 1] + 1
    assert write_progress(builder, decision) - start // 2 == decision_lead
    builder.set(decision, dec_valid=1, dec_ok=1, dec_start=start % framer.SIDX_MOD)
    issue = [decision + framer.ISSUE_AFTER_DECISION + k * framer.period(cp_long) // 2
             for k in range(num_data + 2)]
    return builder, decision, issue


def early_slip_at(builder, issue, window):
    """Move window early by a slip measured on window - 6, requested in the middle of a read."""
    builder.slip(issue[window - 3] + 100, 0, False, window)


def check_cut(name, actual, issue, windows, cut_cycle, data):
    """Windows 0 to windows - 1 on the nominal grid, then one cut strobe and no packet end."""
    firsts = [w["first"] for w in actual.windows]
    want = [cycle + framer.ISSUE_TO_FIRST for cycle in issue[:windows]]
    assert firsts == want, f"{name}: windows first at {firsts}, expected {want}"
    assert actual.cuts == [(cut_cycle, 0, data)], f"{name}: cuts {actual.cuts}, expected {[(cut_cycle, 0, data)]}"
    assert not actual.pkt_done, f"{name}: pkt_done {actual.pkt_done} for a cut packet"


@cocotb.test()
async def test_overrun_at_decision(dut):
    """A decision 1,019 pairs behind the write side issues LS1, one at 1,020 cuts the packet before it."""
    await start_clock(dut)
    start = 1800
    builder, decision, issue = overrun_packet(start, CUT_LEAD - 2)
    _, actual = await run_scenario(dut, "decision lead 1019", builder)
    check_packet_windows("decision lead 1019", actual, start, 0, OVERRUN_DATA)
    assert not actual.cuts, f"decision lead 1019: cuts {actual.cuts}"
    assert [w["first"] for w in actual.windows][0] == issue[0] + framer.ISSUE_TO_FIRST

    builder, decision, issue = overrun_packet(start, CUT_LEAD - 1)
    _, actual = await run_scenario(dut, "decision lead 1020", builder)
    check_cut("decision lead 1020", actual, issue, 0, decision + 3, 0)
    log(f"overrun at the decision: LS1 issued at lead 1020, cut in cycle {decision + 2} at lead 1021")


@cocotb.test()
async def test_overrun_bound(dut):
    """Every window waits at lead 1,020 and is issued; an early slip that takes one more pair cuts the packet
    exactly when the slipped window was due, while one that keeps the pair does not."""
    await start_clock(dut)
    window = OVERRUN_CUT_WINDOW

    # Odd start: the early slip keeps the first pair, so the lead stays at the bound
    builder, _, issue = overrun_packet(1801, CUT_LEAD - 2)
    early_slip_at(builder, issue, window)
    _, actual = await run_scenario(dut, "at the bound", builder)
    check_packet_windows("at the bound", actual, 1801, 0, OVERRUN_DATA, slips={window: -1})
    assert not actual.cuts, f"at the bound: cuts {actual.cuts}"
    assert len(actual.pkt_done) == 1, f"at the bound: pkt_done {actual.pkt_done}"

    # Even start: the early slip takes one more pair, so window 6 reaches lead 1,021 and is cut
    builder, _, issue = overrun_packet(1800, CUT_LEAD - 2)
    early_slip_at(builder, issue, window)
    _, actual = await run_scenario(dut, "one past the bound", builder)
    check_cut("one past the bound", actual, issue, window, issue[window] + 1, window - 2)
    log(f"bound: cut in cycle {issue[window]}, after {window - 2} data windows")


@cocotb.test()
async def test_overrun_with_abort(dut):
    """seq_abort in the cycle of the cut wins and nothing is reported; one cycle later the cut is reported."""
    await start_clock(dut)
    window = OVERRUN_CUT_WINDOW
    for delay, reported in ((0, False), (1, True)):
        name = f"abort {delay} cycles after the cut"
        builder, _, issue = overrun_packet(1800, CUT_LEAD - 2)
        early_slip_at(builder, issue, window)

        # Clear enable one cycle before seq_abort, which the sequencer registers
        builder.fill(issue[window] + delay - 1, OVERRUN_LENGTH, enable=0)
        _, actual = await run_scenario(dut, name, builder)
        assert actual.strobes["seq_abort"][:1] == [issue[window] + delay], (
            f"{name}: seq_abort at {actual.strobes['seq_abort']}, expected {issue[window] + delay}")
        if reported:
            check_cut(name, actual, issue, window, issue[window] + 1, window - 2)
        else:
            assert not actual.cuts, f"{name}: cuts {actual.cuts}"
            assert len(actual.windows) == window, f"{name}: {len(actual.windows)} windows"
        log(f"{name}: {'cut reported' if reported else 'no cut'}")


@cocotb.test()
async def test_overrun_with_slip(dut):
    """A slip request of the packet in the cycle of its cut is discarded and gets no acknowledgement."""
    await start_clock(dut)
    window = OVERRUN_CUT_WINDOW
    for late in (False, True):
        name = f"{'late' if late else 'early'} slip in the cut cycle"
        builder, _, issue = overrun_packet(1800, CUT_LEAD - 2)
        early_slip_at(builder, issue, window)
        builder.slip(issue[window], 0, late, window + 1)
        _, actual = await run_scenario(dut, name, builder)
        check_cut(name, actual, issue, window, issue[window] + 1, window - 2)
        want = [(issue[window - 3] + 101, 0, 0, window)]
        assert actual.slip_ack == want, f"{name}: slip_ack {actual.slip_ack}, expected {want}"
        log(f"{name}: discarded")


def presence_issue(builder, start):
    """Earliest issue cycle that the presence rule allows for a window starting at sample start."""
    return builder.pair_cycle[(start + 511) // 2] + ROT_DELAY + 2


@cocotb.test()
async def test_overrun_back_to_back(dut):
    """A packet is cut while the next one is already decided: only the first is cut, the cut holds the next
    issue for a cycle, and the second packet is issued completely. A decision that holds the first packet's
    window at the bound also cuts it."""
    await start_clock(dut)
    second = 8400
    for hold in (False, True):
        name = "decision holding a window at the bound" if hold else "cut with the next packet decided"
        builder, _, issue = overrun_packet(1800, CUT_LEAD - 2, length=9000)
        if hold:
            window = OVERRUN_DATA
            cut_cycle = issue[window] + 1
            decision = issue[window] - 1
        else:
            window = OVERRUN_DATA + 1
            early_slip_at(builder, issue, window)
            cut_cycle = issue[window]
            decision = issue[window - 1] - 40

        # Start the next packet after the first one re-arms the detector, and decide it early
        builder.packet(second, decide=False)
        assert decision > builder.sample_cycle(second - 64), f"{name}: decision before the plateau fall"
        builder.set(decision, dec_valid=1, dec_ok=1, dec_start=second)

        _, actual = await run_scenario(dut, name, builder)
        first = [w for w in actual.windows if w["tag"][0] == 0]
        assert [w["first"] for w in first] == [c + framer.ISSUE_TO_FIRST for c in issue[:window]], (
            f"{name}: first packet windows at {[w['first'] for w in first]}")
        assert actual.cuts == [(cut_cycle + 1, 0, window - 2)], f"{name}: cuts {actual.cuts}"
        check_packet_windows(name, actual, second, 0, OVERRUN_DATA, pkt=1)
        later = [w for w in actual.windows if w["tag"][0] == 1]
        ls1 = max(cut_cycle + 2, presence_issue(builder, second), issue[window - 1] + framer.period(0) // 2)
        assert later[0]["first"] == ls1 + framer.ISSUE_TO_FIRST, (
            f"{name}: second packet's LS1 first at {later[0]['first']}, expected {ls1 + framer.ISSUE_TO_FIRST}")
        assert [pkt for _, pkt in actual.pkt_done] == [1], f"{name}: pkt_done {actual.pkt_done}"
        log(f"{name}: first packet cut in cycle {cut_cycle}, second packet's LS1 issued in cycle {ls1}")
