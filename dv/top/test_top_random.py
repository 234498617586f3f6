"""Random back-to-back packets with settings committed between them."""

import os

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge
from cocotb.utils import get_sim_time

import top_packets as tp
import top_random as tr
from top_checks import (BUILD_MASK, DRAIN_MARGIN, QUIET_CYCLES, check_strobes, model_tables, packets_entered,
                        packets_issued, setting_words, table_words)
from top_env import NUM_ANT, REGS, Beat, Runner, check_assertions, start

try:
    from ck_model.seeds import named_rng
except ImportError:
    named_rng = None


def env_seeds():
    names = [item.strip() for item in os.environ.get("CK_RANDOM_SEEDS", "").split(",") if item.strip()]
    assert names, "no seeds named in CK_RANDOM_SEEDS"
    return names


def env_range(name, default):
    low, _, high = os.environ.get(name, default).partition(",")
    return int(low), int(high or low)


async def wait_until(dut, cycle):
    now = int(dut.cycle.value)
    if cycle > now:
        await ClockCycles(dut.clk, cycle - now)


class Session:
    """One seed's stream with its commits and reads on the APB port."""

    def __init__(self, dut, apb, sequence):
        self.dut = dut
        self.apb = apb
        self.sequence = sequence
        self.origin = 0
        self.staged = reset_words()
        self.commits = 0
        self.superseded = 0
        self.refused = 0
        self.reads = []

    def now(self):
        return int(self.dut.cycle.value) - self.origin

    def pending(self, words):
        return [(address, value) for address, value in words.items() if self.staged.get(address) != value]

    async def stage(self, words, until=None):
        """Write the staged words that differ, stopping before model cycle until when one is given."""
        for address, value in self.pending(words):
            if until is not None and self.now() + tr.ACCESS_CYCLES > until:
                return
            await self.apb.write_ok(address, value)
            self.staged[address] = value

    async def commit(self, event):
        await self.stage(event.words)
        await wait_until(self.dut, self.origin + event.cycle)
        self.late(event)
        landed = self.now()
        await self.apb.write_ok(REGS.REG_COMMIT, REGS.COMMIT_COMMIT)
        status = await self.apb.read_ok(REGS.REG_STATUS)
        if event.kind == "refuse":
            assert status & REGS.STATUS_CFG_ERR, f"{event.label}: the commit was accepted"
            await self.apb.write_ok(REGS.REG_STATUS, REGS.STATUS_CFG_ERR)
            self.refused += 1
        else:
            assert not status & REGS.STATUS_CFG_ERR, f"{event.label}: a valid set was refused at commit"
            self.commits += 1
            self.superseded += event.label.startswith("superseded")
        self.dut._log.info(f"seed {self.sequence.name}: {event.label} committed at model cycle {landed}, "
                           f"planned {event.cycle}")

    async def exact(self, event):
        """Commit with the access phase in the cycle that ends at the edge after model cycle event.cycle begins."""
        await self.stage(event.words)
        dut = self.dut
        target = self.origin + event.cycle
        assert int(dut.cycle.value) < target - 2, f"testbench: {event.label} staged too late for cycle {event.cycle}"
        while int(dut.cycle.value) < target - 2:
            await FallingEdge(dut.clk)
        assert int(dut.cycle.value) == target - 2, f"testbench: {event.label} missed its setup cycle"

        # Write from the next falling edge, so that the access phase ends at the target cycle's edge
        error = await self.apb.write(REGS.REG_COMMIT, REGS.COMMIT_COMMIT)
        assert error == 0, f"{event.label}: pslverr {error}"
        status = await self.apb.read_ok(REGS.REG_STATUS)
        assert not status & REGS.STATUS_CFG_ERR, f"{event.label}: a valid set was refused at commit"
        self.commits += 1
        self.dut._log.info(f"seed {self.sequence.name}: {event.label} committed in model cycle {event.cycle}")

    def late(self, event):
        # A commit or read past its window would test another case than the model's, so the seed cannot run
        now = self.now()
        assert event.latest is None or now <= event.latest, (
            f"testbench: {event.label} reached the port at model cycle {now}, after its latest cycle {event.latest}")

    async def read(self, event):
        if event.cycle is not None:
            await wait_until(self.dut, self.origin + event.cycle)
            self.late(event)
        for address in event.read.words:
            event.read.seen[address] = await self.apb.read_ok(address)
        self.reads.append(event)

    async def play(self, events):
        """Act on every timed event in order, staging the next commit's words in the idle cycles between."""
        for n, event in enumerate(events):
            if event.cycle is None:
                continue
            upcoming = next((e for e in events[n:] if e.kind in ("commit", "exact")), None)
            if upcoming is not None and event is not upcoming:
                await self.stage(upcoming.words, until=event.cycle)
            if event.kind == "read":
                await self.read(event)
            elif event.kind == "exact":
                await self.exact(event)
            else:
                if event.kind == "refuse":
                    await self.stage(event.words)
                await self.commit(event)


def reset_words():
    """Staged words after reset, from the register reset values."""
    config = tp.reset_config(8)
    config.ant_mask = BUILD_MASK
    return setting_words(config)


async def configure(dut, session, tables):
    """Load the tables, commit the first set from the reset values on, unmask interrupts and enable."""
    apb = session.apb
    for address, value in table_words(tables).items():
        await apb.write_ok(address, value)
    await session.stage(setting_words(session.sequence.configs[0]))
    await apb.write_ok(REGS.REG_COMMIT, REGS.COMMIT_COMMIT)
    status = await apb.read_ok(REGS.REG_STATUS)
    assert not status & REGS.STATUS_CFG_ERR, "the first set was refused at commit"
    await apb.write_ok(REGS.REG_STATUS, REGS.STATUS_ALL)
    await apb.write_ok(REGS.REG_IRQ_EN, REGS.STATUS_ALL & ~REGS.STATUS_PKT_DONE & ~REGS.STATUS_DETECT)
    await apb.write_ok(REGS.REG_CTRL, REGS.CTRL_ENABLE)
    ctrl = await apb.read_ok(REGS.REG_CTRL)
    assert ctrl == REGS.CTRL_ENABLE, "enable refused with the model's tables"
    dut._log.info(f"seed {session.sequence.name}: tables loaded, set 0 committed, receiver enabled")


def expected_counters(expected, drops):
    return {REGS.CNT_DETECT: expected.detections, REGS.CNT_FALSE_TRIG: expected.false_triggers,
            REGS.CNT_SYNC_FAIL: expected.sync_failures, REGS.CNT_PACKET: packets_issued(expected),
            REGS.CNT_DROP: drops, REGS.CNT_MISMATCH: 0, REGS.CNT_ALIGN_OVERRUN: expected.overruns}


async def check_counters(apb, expected, drops):
    wrong = []
    for n, value in expected_counters(expected, drops).items():
        seen = await apb.read_ok(REGS.REG_CNT(n))
        if seen != value:
            wrong.append(f"counter {n} reads {seen}, model {value}")
    status = await apb.read_ok(REGS.REG_STATUS)
    overflow = any(any(p.overflow) for p in expected.packets if p.decision.ok)
    want = {REGS.STATUS_DETECT: expected.detections > 0, REGS.STATUS_PKT_DONE: packets_issued(expected) > 0,
            REGS.STATUS_SYNC_FAIL: expected.sync_failures > 0, REGS.STATUS_FALSE_TRIG: expected.false_triggers > 0,
            REGS.STATUS_FFT_OVF: overflow, REGS.STATUS_DROP: drops > 0, REGS.STATUS_VALID_MISMATCH: False,
            REGS.STATUS_CFG_ERR: False, REGS.STATUS_ALIGN_OVERRUN: expected.overruns > 0}
    for bit, value in want.items():
        if bool(status & bit) != value:
            wrong.append(f"STATUS bit {bit:#x} is {bool(status & bit)}, model {value}")
    return wrong


async def run_seed(dut, tables, name, **options):
    """Stream one seed's packets with its commits, compare beats, strobes, results and counters with the model."""
    sequence = tr.build_sequence(tables, name, **options)
    problem = tr.plan(sequence, tables, named_rng(f"top/random/{name}/plan"))
    assert problem is None, f"testbench: {problem}"
    compared, beats, problems, _ = await run_sequence(dut, tables, sequence)
    return compared, beats, problems


async def run_sequence(dut, tables, sequence):
    """Stream a planned sequence and compare; also return the run's start cycle and strobe records."""
    name = sequence.name
    result = sequence.result
    expected = tr.expected_view(sequence)
    for n, (config, spec) in enumerate(zip(sequence.configs, sequence.specs)):
        dut._log.info(f"seed {name}: packet {n}: {tr.describe_spec(spec)}; set {n}: {tr.describe(config)}")
    dut._log.info(f"seed {name}: model acquires {len(result.packets)} packets, "
                  f"{sum(p.decision.ok for p in result.packets)} decided, {len(expected.beats)} beats, "
                  f"{len(result.drops)} drops, ready {'random' if sequence.ready is not None else 'high'}, "
                  f"{sum(e.kind != 'read' for e in sequence.events)} commits planned, "
                  f"{len(sequence.skipped_reads)} reads without a window")

    # Start from reset, stop any stimulus left by a seed that ended early, then commit the first set
    if get_sim_time(unit="ps") > 0:
        await FallingEdge(dut.clk)
    apb = await start(dut)
    await Runner(dut, f"seed {name} idle").run()
    session = Session(dut, apb, sequence)
    await configure(dut, session, tables)
    runner = Runner(dut, f"seed {name}")
    valid, pairs = tp.stimulus(sequence.samples, BUILD_MASK)
    run_id = await runner.run((valid, pairs), sequence.ready)
    origin = runner.start_cycle(run_id) + 1
    session.origin = origin
    await session.play(sequence.events)

    # Drain, then read what the last packets left
    await wait_until(dut, origin + sequence.cycles)
    waited = 0
    while int(dut.beat_count.value) < len(expected.beats) and waited < DRAIN_MARGIN:
        await ClockCycles(dut.clk, 64)
        waited += 64
    await ClockCycles(dut.clk, QUIET_CYCLES)
    for event in sequence.events:
        if event.cycle is None:
            await session.read(event)

    # Compare every beat, then the strobes, reads and counters
    problems = []
    beats = runner.beats(run_id)
    differing = tp.compare_beats(beats, expected.beats)
    if differing:
        problems.append(f"{len(differing)} beats differ, first: {differing[0]}")
    if len(beats) != len(expected.beats):
        problems.append(f"{len(beats)} beats, model {len(expected.beats)}")
    try:
        check_strobes(runner.events(run_id), expected.detections,
                      expected.false_triggers + expected.sync_failures
                      + packets_entered(expected, sequence.samples.shape[1]), f"seed {name}")
    except AssertionError as error:
        problems.append(str(error))
    for event in session.reads:
        problems += [f"{event.label} at model cycle {event.cycle}: {text}" for text in event.read.problems]
    problems += await check_counters(apb, expected, len(result.drops))
    await check_assertions(dut)
    compared = sum(1 for p in result.packets if p.decision.ok)
    dut._log.info(f"seed {name}: {compared} packets, {len(beats)} beats, {len(session.reads)} register reads, "
                  f"{session.commits} commits ({session.superseded} superseded), {session.refused} refused, "
                  f"{len(problems)} problems")
    return compared, len(beats), problems, (origin, runner.events(run_id))


@cocotb.test()
async def random_sequences(dut):
    """Seeds of 3 to 5 random packets, each set committed at a random cycle of the packet before."""
    tables = model_tables()
    assert named_rng is not None, "cannot draw random sequences: ck_model.seeds is not importable"
    seeds = env_seeds()
    packets = env_range("CK_RANDOM_PACKETS", "3,5")
    max_data = int(os.environ.get("CK_RANDOM_DATA", "4"))
    failures = []
    compared = beats = 0
    for name in seeds:
        dut._log.info(f"seed {name}: start")
        try:
            count, seen, problems = await run_seed(dut, tables, name, packets=packets, max_data=max_data)
            compared += count
            beats += seen
        except AssertionError as error:
            problems = [str(error)]
        if problems:
            failures.append(f"seed {name}: " + "; ".join(problems[:4]))
            dut._log.error(f"seed {name}: FAILED: " + "; ".join(problems))
        else:
            dut._log.info(f"seed {name}: passed")
    dut._log.info(f"random: {len(seeds)} seeds, {len(seeds) - len(failures)} passed, {compared} decided packets "
                  f"and {beats} beats compared")
    assert not failures, f"{len(failures)} of {len(seeds)} seeds failed: " + " | ".join(failures)


async def directed(dut, name, first, count, antennas, max_data=4):
    """Rerun packets first to first + count - 1 of a named seed that once failed."""
    assert NUM_ANT == antennas, f"this case runs on the {antennas}-antenna build, this one has {NUM_ANT}"
    tables = model_tables()
    compared, beats, problems = await run_seed(dut, tables, name, first=first, count=count, max_data=max_data)
    assert not problems, f"seed {name}, packets {first} to {first + count - 1}: " + "; ".join(problems[:4])


@cocotb.test()
async def freeze_and_false_trigger_in_one_pair(dut):
    """A trigger on sample 0 of a pair and its false trigger on sample 1 (seed long-small-7-3, packets 2 to 4)."""
    await directed(dut, "long-small-7-3", 2, 3, 1, max_data=12)


@cocotb.test()
async def mask_change_then_detection_across_rearm(dut):
    """Mask 0xf then 0x8 with no gap: the second detection's sums reach back past the re-arm (seed large-1-2)."""
    await directed(dut, "large-1-2", 0, 2, 4)


async def commit_meets_detection(dut, name, offset):
    """Commit a new set with its access phase offset cycles from the second packet's detection."""
    assert NUM_ANT == 1, "the commit timing cases run on the one-antenna build"
    tables = model_tables()
    sequence = tr.build_meeting(tables, name)
    first, second = sequence.configs[0], sequence.configs[-1]

    # The detection takes the set committed before its cycle, never one committed in it
    taken = [first, second] if offset < 0 else [first, first]
    other = [first, first] if offset < 0 else [first, second]
    sequence.configs = other
    alternative = tr.expect(sequence, tables)
    sequence.configs = taken
    result = tr.expect(sequence, tables)
    assert len(result.packets) == 2 and all(p.decision.ok for p in result.packets), (
        f"seed {name}: the model did not receive both packets")
    differ = tp.compare_beats([recorded_form(beat) for _, beat in alternative.stream], [b for _, b in result.stream])
    assert differ or len(alternative.stream) != len(result.stream), (
        f"seed {name}: both sets give the same beats, so the case cannot tell them apart")

    # Place the commit against the model's detection cycle and read every result register
    detection = tr.rx.smp_cycle(result.packets[1].trigger) + tr.FREEZE_LATENCY
    reads, skipped = tr.plan_reads(sequence, named_rng(f"top/random/{name}/plan"))
    sequence.skipped_reads = skipped
    commit = tr.Event(cycle=detection + offset, kind="exact", words=setting_words(second),
                      label=f"set 1, {offset:+d} cycles from the detection of packet 1")
    sequence.events = sorted([commit] + [e for e in reads if e.cycle is not None], key=lambda e: e.cycle)
    sequence.events += [e for e in reads if e.cycle is None]
    compared, beats, problems, (origin, events) = await run_sequence(dut, tables, sequence)

    # Check that the detection came in the cycle the case was built around
    freezes = [cycle - origin for cycle, kind, value in events if kind == "agc_freeze" and value == 1]
    assert len(freezes) > 1 and freezes[1] == detection, (
        f"testbench: second detection in model cycle {freezes[1:2]}, the case was placed at {detection}")
    assert not problems, f"seed {name}, commit {offset:+d} cycles from the detection: " + "; ".join(problems[:4])


def recorded_form(beat):
    """A model beat in the form that the harness records."""
    return Beat(index=0, cycle=0, lanes=[tuple(lane) for lane in beat["lanes"]], last=int(beat["last"]),
                user=int(beat["pkt_first"]) | int(beat["pkt_last"]) << 1 | int(beat.get("early_end", 0)) << 2)


@cocotb.test()
async def commit_in_detection_cycle(dut):
    """A commit in the cycle of a detection leaves that packet with the set before it."""
    await commit_meets_detection(dut, "meet-small-1", 0)


@cocotb.test()
async def commit_one_cycle_before_detection(dut):
    """A commit one cycle ahead of a detection gives that packet the new set."""
    await commit_meets_detection(dut, "meet-small-1", -1)
