"""Packet tests through the whole receiver, checked against the reference model."""

import random

import cocotb
import numpy as np
from cocotb.handle import Force, Release
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

import top_packets as tp
from top_env import NUM_ANT, REGS, Apb, Runner, check_assertions, reset, start, unpack_lanes

BUILD_MASK = (1 << NUM_ANT) - 1
STATE_SEARCH = 1 << REGS.STATE_SEQ_SHIFT | REGS.STATE_ENABLED
STATE_RUN = 4 << REGS.STATE_SEQ_SHIFT | REGS.STATE_ENABLED
DRAIN_MARGIN = 4000
QUIET_CYCLES = 300

# Longest stall without a drop from any start, from the interface's stall bound table
STALL_BOUND = {0: 374, 1: 438}

# Longest stall that starts when a symbol becomes visible, two cycles more
STALL_BOUND_VISIBLE = {0: 376, 1: 440}


def model_tables():
    tp.require_model()
    return tp.air.make_tables()


def table_words(tables):
    """Register words of the short and long coefficients, long QPSK codes and pilots."""
    words = {}
    for base, codes, count in ((REGS.REG_SHORT_COEF, tables.short_coef, REGS.SHORT_COEF_WORDS),
                               (REGS.REG_LONG_COEF, tables.long_coef, REGS.LONG_COEF_WORDS)):
        codes = np.asarray(codes)
        for w in range(count):
            word = 0
            for m in range(REGS.COEF_PER_WORD):
                i_code, q_code = (int(v) for v in codes[w * REGS.COEF_PER_WORD + m])
                word |= (i_code | q_code << 2) << (REGS.COEF_BITS * m)
            words[base(w)] = word
    qpsk = np.asarray(tables.long_qpsk)
    for w in range(REGS.LONG_QPSK_WORDS):
        words[REGS.REG_LONG_QPSK(w)] = sum(int(qpsk[w * REGS.QPSK_PER_WORD + m]) << (2 * m)
                                           for m in range(REGS.QPSK_PER_WORD))
    for n, (bin_number, code) in enumerate(zip(tables.pilot_bins, tables.pilot_qpsk)):
        words[REGS.REG_PILOT(n)] = int(bin_number) % 512 | int(code) << REGS.PILOT_QPSK_SHIFT
    return words


def setting_words(config):
    """Staged and live register words of a model configuration."""
    timing = config.timing
    track = config.track
    words = {
        REGS.REG_PKT: config.cp_long | (config.ant_mask & BUILD_MASK) << REGS.PKT_ANT_MASK_SHIFT
        | config.num_data << REGS.PKT_NUM_DATA_SHIFT,
        REGS.REG_FFT: config.fft_shift,
        REGS.REG_TIMING0: timing.nc << REGS.TIMING0_NC_SHIFT | timing.backoff << REGS.TIMING0_BACKOFF_SHIFT
        | timing.tol << REGS.TIMING0_TOL_SHIFT | timing.ls2_peak_frac << REGS.TIMING0_PEAK_SHIFT,
        REGS.REG_TIMING1: (timing.search_offset & REGS.TIMING1_OFFSET_MASK)
        | timing.search_len << REGS.TIMING1_LEN_SHIFT,
        REGS.REG_TRACK: track.phase_gain << REGS.TRACK_PHASE_GAIN_SHIFT | track.freq_gain << REGS.TRACK_FREQ_GAIN_SHIFT
        | track.slope_gain << REGS.TRACK_SLOPE_GAIN_SHIFT | track.rate_gain << REGS.TRACK_RATE_GAIN_SHIFT
        | (REGS.TRACK_NCO_EN if track.nco_en else 0) | (REGS.TRACK_SLIP_EN if track.slip_en else 0),
        REGS.REG_EQ: config.eq.out_scale << REGS.EQ_OUT_SCALE_SHIFT
        | config.eq.weight_scale << REGS.EQ_WEIGHT_SCALE_SHIFT,
        REGS.REG_SMOOTH: REGS.SMOOTH_EN if config.chest.smooth_en else 0,
        REGS.REG_DET0: config.detect.plateau_frac << REGS.DET0_PLATEAU_FRAC_SHIFT
        | config.detect.plateau_hold << REGS.DET0_PLATEAU_HOLD_SHIFT
        | config.detect.confirm_frac << REGS.DET0_CONFIRM_FRAC_SHIFT,
        REGS.REG_DET1: config.detect.acc_len << REGS.DET1_ACC_LEN_SHIFT
        | config.detect.fall_timeout << REGS.DET1_FALL_TIMEOUT_SHIFT,
    }
    taps = np.asarray(config.chest.smooth_taps)
    for h in range(taps.shape[0]):
        for j in range(taps.shape[1]):
            words[REGS.REG_SMOOTH_TAP(h, j)] = int(taps[h, j]) & REGS.SMOOTH_TAP_MASK
    return words


async def commit(apb, config):
    for address, value in setting_words(config).items():
        await apb.write_ok(address, value)
    await apb.write_ok(REGS.REG_STATUS, REGS.STATUS_CFG_ERR)
    await apb.write_ok(REGS.REG_COMMIT, REGS.COMMIT_COMMIT)
    status = await apb.read_ok(REGS.REG_STATUS)
    assert not status & REGS.STATUS_CFG_ERR, "the test's packet settings were refused at commit"


async def configure(dut, apb, tables, config, irq_mask=REGS.STATUS_ALL & ~REGS.STATUS_PKT_DONE & ~REGS.STATUS_DETECT):
    """Load the tables, commit the settings, unmask interrupts and enable the receiver."""
    for address, value in table_words(tables).items():
        await apb.write_ok(address, value)
    await commit(apb, config)
    await apb.write_ok(REGS.REG_STATUS, REGS.STATUS_ALL)
    await apb.write_ok(REGS.REG_IRQ_EN, irq_mask)
    await apb.write_ok(REGS.REG_CTRL, REGS.CTRL_ENABLE)
    ctrl = await apb.read_ok(REGS.REG_CTRL)
    assert ctrl == REGS.CTRL_ENABLE, "enable refused with the model's tables"
    dut._log.info("configured: tables loaded, settings committed, receiver enabled")


async def wait_beats(dut, count, limit, what, idle=1600):
    """Wait until count beats were accepted, limit cycles passed, or the output rested idle cycles after the input."""
    waited = 0
    rested = 0
    last = int(dut.beat_count.value)
    while int(dut.beat_count.value) < count and waited < limit and rested < idle:
        await ClockCycles(dut.clk, 64)
        waited += 64
        seen = int(dut.beat_count.value)
        rested = rested + 64 if seen == last and int(dut.stim_done.value) else 0
        last = seen
    seen = int(dut.beat_count.value)
    dut._log.info(f"{what}: {seen} of {count} beats after {waited} cycles")
    return seen


async def quiet(dut, what):
    before = int(dut.beat_count.value)
    await ClockCycles(dut.clk, QUIET_CYCLES)
    after = int(dut.beat_count.value)
    assert after == before, f"{what}: {after - before} unexpected beats after the expected ones"


def strobe_rises(events, name, after=0):
    return [cycle for cycle, kind, value in events if kind == name and value == 1 and cycle >= after]


def check_strobes(events, freezes, releases, what):
    """Count freeze and release strobes and check that they alternate, starting with a freeze."""
    rises = sorted([(c, "agc_freeze") for c in strobe_rises(events, "agc_freeze")]
                   + [(c, "agc_release") for c in strobe_rises(events, "agc_release")])
    names = [name for _, name in rises]
    assert names.count("agc_freeze") == freezes, f"{what}: {names.count('agc_freeze')} freezes, expected {freezes}"
    assert names.count("agc_release") == releases, (
        f"{what}: {names.count('agc_release')} releases, expected {releases}")
    for n, name in enumerate(names):
        assert name == ("agc_freeze" if n % 2 == 0 else "agc_release"), f"{what}: strobes out of order {rises}"


def fail_on_beats(beats, expected, what, first_expected=0):
    problems = tp.compare_beats(beats, expected, first_expected)
    assert not problems, f"{what}: {len(problems)} beats differ from the model, first: {problems[0]}"


def packets_issued(expected):
    """Packets whose every window the model issued."""
    return sum(1 for packet, config in zip(expected.packets, expected.configs)
               if packet.decision.ok and len(packet.windows) == config.num_data + 2)


def packets_entered(expected, total_samples):
    return sum(1 for kind, sample in expected.events if kind == "pkt_end" and sample <= total_samples)


async def check_results(apb, expected, what, drops=0):
    """Compare result registers, counters and status bits with the model."""
    last = [p for p in expected.packets if p.decision.ok][-1]
    wrong = []
    for address, value in tp.result_registers(last, expected.configs[-1]).items():
        seen = await apb.read_ok(address)
        if seen != value:
            wrong.append(f"{address:#05x} reads {seen:#x}, model {value:#x}")
    counters = {REGS.CNT_DETECT: expected.detections, REGS.CNT_FALSE_TRIG: expected.false_triggers,
                REGS.CNT_SYNC_FAIL: expected.sync_failures, REGS.CNT_PACKET: packets_issued(expected),
                REGS.CNT_DROP: drops, REGS.CNT_MISMATCH: 0}
    for n, value in counters.items():
        seen = await apb.read_ok(REGS.REG_CNT(n))
        if seen != value:
            wrong.append(f"counter {n} reads {seen}, model {value}")
    status = await apb.read_ok(REGS.REG_STATUS)
    overflow = any(any(p.overflow) for p in expected.packets if p.decision.ok)
    want = {REGS.STATUS_DETECT: True, REGS.STATUS_PKT_DONE: True, REGS.STATUS_SYNC_FAIL: expected.sync_failures > 0,
            REGS.STATUS_FALSE_TRIG: expected.false_triggers > 0, REGS.STATUS_FFT_OVF: overflow,
            REGS.STATUS_DROP: drops > 0, REGS.STATUS_VALID_MISMATCH: False, REGS.STATUS_CFG_ERR: False}
    for bit, value in want.items():
        if bool(status & bit) != value:
            wrong.append(f"STATUS bit {bit:#x} is {bool(status & bit)}, model {value}")
    assert not wrong, f"{what}: {len(wrong)} results differ: " + "; ".join(wrong)


async def run_and_check(dut, apb, runner, samples, expected, what, gaps=None, ready=None, seed=0):
    """Stream a capture, wait for every expected beat and compare beats, strobes and results."""
    valid, pairs = tp.stimulus(samples, BUILD_MASK, gaps)
    ready_cycles = len(valid) + DRAIN_MARGIN if ready == "random" else 0
    pattern = tp.random_ready(ready_cycles, np.random.default_rng(seed)) if ready_cycles else None
    run_id = await runner.run((valid, pairs), pattern)
    dut._log.info(f"{what}: model expects {len(expected.beats)} beats from {len(expected.packets)} packets")
    await wait_beats(dut, len(expected.beats), len(valid) + DRAIN_MARGIN, what)
    await quiet(dut, what)
    beats = runner.beats(run_id)
    fail_on_beats(beats, expected.beats, what)
    assert len(beats) == len(expected.beats), f"{what}: {len(beats)} beats, model {len(expected.beats)}"
    entered = packets_entered(expected, samples.shape[1])
    check_strobes(runner.events(run_id), expected.detections,
                  expected.false_triggers + expected.sync_failures + entered, what)
    await check_results(apb, expected, what)
    dut._log.info(f"{what}: {len(beats)} beats, strobes and results match the model")
    return run_id


@cocotb.test()
async def harness_records_stream(dut):
    """The harness records exactly the beats a legal stream hands over under its ready pattern."""
    await start(dut)
    runner = Runner(dut, "harness")
    rng = random.Random(3)
    ready = [1 if rng.random() < 0.6 else 0 for _ in range(400)]
    run_id = await runner.run(ready=ready, ready_default=1)
    sent = []
    holding = False
    payload = (0, 0, 0)
    for _ in range(300):
        await FallingEdge(dut.clk)
        if not holding:
            valid = int(rng.random() < 0.7)
            payload = (rng.getrandbits(80), rng.getrandbits(1), rng.getrandbits(3))
        dut.m_axis_tvalid.value = Force(valid)
        dut.m_axis_tdata.value = Force(payload[0])
        dut.m_axis_tlast.value = Force(payload[1])
        dut.m_axis_tuser.value = Force(payload[2])
        await Timer(10, unit="ps")
        accepted = valid and int(dut.m_axis_tready.value)
        holding = valid and not accepted
        if accepted:
            sent.append(payload)
    await FallingEdge(dut.clk)
    for name in ("m_axis_tvalid", "m_axis_tdata", "m_axis_tlast", "m_axis_tuser"):
        getattr(dut, name).value = Release()
    await ClockCycles(dut.clk, 4)
    beats = runner.beats(run_id)
    recorded = [(sum(((lane[0] & 0xFFFF) | (lane[1] & 0xFFFF) << 16 | lane[2] << 32) << (40 * n)
                     for n, lane in enumerate(beat.lanes)), beat.last, beat.user) for beat in beats]
    assert len(sent) > 100, "too few beats accepted to check the harness"
    assert recorded == sent, f"harness recorded {len(recorded)} beats, {len(sent)} were handed over"
    assert all(unpack_lanes(p[0]) == b.lanes for p, b in zip(sent, beats))
    dut._log.info(f"harness: {len(sent)} forced beats recorded in order")
    await check_assertions(dut)


@cocotb.test()
async def single_packet_then_valid_low(dut):
    """One 3-symbol packet whose input stops after its last sample: every symbol must come out."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=3)
    samples = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/single"))
    expected = tp.expected_single(samples, tables, config)
    assert expected.beats, "the model received nothing from the test packet"
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    enabled_state = await apb.read_ok(REGS.REG_STATE)
    await run_and_check(dut, apb, Runner(dut, "single"), samples, expected, "single packet")
    assert enabled_state == STATE_SEARCH, f"STATE {enabled_state:#x} after enable, expected search"

    # Stay in run when the input stops before the re-arm index
    entered = packets_entered(expected, samples.shape[1]) == 1
    want = STATE_SEARCH if entered else STATE_RUN
    state = await apb.read_ok(REGS.REG_STATE)
    assert state == want, f"STATE {state:#x} after the packet, expected {want:#x}"
    await check_assertions(dut)


@cocotb.test()
async def input_gaps_and_random_ready(dut):
    """The same kind of packet with bursts of input gaps and a random tready gives the model's beats."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=3)
    samples = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/gaps", tail=300))
    expected = tp.expected_single(samples, tables, config)
    gaps = tp.gap_pattern(samples.shape[1], np.random.default_rng(101))
    dut._log.info(f"gaps: {int(gaps.sum())} gap cycles")
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    await run_and_check(dut, apb, Runner(dut, "gaps"), samples, expected, "gaps and random ready",
                        gaps=gaps, ready="random", seed=102)
    await check_assertions(dut)


@cocotb.test()
async def back_to_back_packets_new_settings(dut):
    """Two packets with no gap between them, CP 128 with 2 symbols then CP 64 with 3, settings changed between."""
    tables = model_tables()
    first = tp.settings(NUM_ANT, cp_long=1, num_data=2, nc=40, backoff=24)
    second = tp.settings(NUM_ANT, cp_long=0, num_data=3, nc=48, backoff=8)
    a = tp.packet_capture(tables, NUM_ANT, first, "top/b2b", packet=1)
    b = tp.packet_capture(tables, NUM_ANT, second, "top/b2b", packet=2, lead=0, tail=300)
    samples = tp.even(np.concatenate([a, b], axis=1))
    expected = tp.expected_sequence(samples, tables, [first, second])
    assert len(expected.packets) == 2 and all(p.decision.ok for p in expected.packets), (
        "the model did not receive both test packets")
    apb = await start(dut)
    await configure(dut, apb, tables, first)
    runner = Runner(dut, "back to back")
    valid, pairs = tp.stimulus(samples, BUILD_MASK)
    pattern = tp.random_ready(len(valid) + DRAIN_MARGIN, np.random.default_rng(201))
    run_id = await runner.run((valid, pairs), pattern)

    # Commit the second packet's settings once the first has triggered
    for _ in range(len(valid)):
        await RisingEdge(dut.clk)
        if int(dut.agc_freeze.value):
            break
    assert int(dut.agc_freeze.value), "back to back: the first packet never triggered"
    await commit(apb, second)
    dut._log.info("back to back: second settings committed after the first trigger")

    await wait_beats(dut, len(expected.beats), len(valid) + DRAIN_MARGIN, "back to back")
    await quiet(dut, "back to back")
    beats = runner.beats(run_id)
    fail_on_beats(beats, expected.beats, "back to back")
    assert len(beats) == len(expected.beats), f"back to back: {len(beats)} beats, model {len(expected.beats)}"
    firsts = [b.index for b in beats if b.pkt_first]
    lasts = [b.index for b in beats if b.pkt_last]
    assert firsts == [0, 2 * 192] and lasts == [2 * 192 - 1, 5 * 192 - 1], f"packet marks at {firsts} and {lasts}"
    check_strobes(runner.events(run_id), expected.detections,
                  expected.false_triggers + expected.sync_failures
                  + packets_entered(expected, samples.shape[1]), "back to back")
    await check_results(apb, expected, "back to back")
    await check_assertions(dut)


async def stall_run(runner, samples, stall):
    """Stream a capture with tready low for stall cycles from the first tvalid."""
    valid, pairs = tp.stimulus(samples, BUILD_MASK)
    run_id = await runner.run((valid, pairs), [0] * stall, ready_default=1, ready_on_valid=True)
    return run_id, len(valid)


@cocotb.test()
async def long_stall_drops_packet(dut):
    """A 1,200-cycle stall drops the packet, marks the early end, interrupts, and the next packet is clean."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=3)
    a = tp.packet_capture(tables, NUM_ANT, config, "top/drop", packet=1, tail=1200)
    b = tp.packet_capture(tables, NUM_ANT, config, "top/drop", packet=2, tail=300)
    samples = tp.even(np.concatenate([a, b], axis=1))
    expected = tp.expected_single(samples, tables, config)
    assert len(expected.packets) == 2, "the model did not receive both test packets"
    first_beats = 192 * config.num_data
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    runner = Runner(dut, "drop")
    run_id, cycles = await stall_run(runner, samples, 1200)

    # Expect two whole symbols of the first packet, the second marked as early end
    kept = 2 * 192
    want = [dict(beat) for beat in expected.beats[:kept]] + expected.beats[first_beats:]
    want[kept - 1]["early_end"] = True
    await wait_beats(dut, len(want), cycles + DRAIN_MARGIN, "drop")
    await quiet(dut, "drop")
    beats = runner.beats(run_id)
    fail_on_beats(beats, want, "drop")
    assert len(beats) == len(want), f"drop: {len(beats)} beats, expected {len(want)}"

    # Check the drop report and the interrupt
    status = await apb.read_ok(REGS.REG_STATUS)
    drops = await apb.read_ok(REGS.REG_CNT(REGS.CNT_DROP))
    assert status & REGS.STATUS_DROP and drops == 1, f"drop: STATUS {status:#x}, drop counter {drops}"
    assert not status & REGS.STATUS_EARLY_END_LOST, "drop: EARLY_END_LOST set although a beat could be marked"
    irq_rises = strobe_rises(runner.events(run_id), "irq")
    assert irq_rises, "drop: no interrupt"
    assert int(dut.irq.value) == 1, "drop: irq low with DROP set and enabled"
    await check_assertions(dut)


def beat_positions(pilot_bins):
    """Pass cycle in which each beat of a symbol is complete, from the equalizer's pass order."""
    pilots = {int(b) for b in pilot_bins}
    positions = []
    count = 0
    for c in range(201):
        for k in (2 * c - 200, 2 * c - 199):
            if k != 0 and abs(k) <= 200 and k not in pilots:
                count += 1
                if count % 2 == 0:
                    positions.append(c)
    return positions


def stall_bound(cp_long, pilot_bins):
    """Longest stall without a drop, 2T - 2 - (a(191) - a(2)), checked against the stated table."""
    period = 320 if cp_long else 288
    positions = beat_positions(pilot_bins)
    assert len(positions) == 192, f"the pilot table gives {len(positions)} beats per symbol"
    bound = 2 * period - 2 - (positions[191] - positions[2])
    assert bound == STALL_BOUND_VISIBLE[cp_long], (
        f"stall bound {bound} from the formula differs from the stated {STALL_BOUND_VISIBLE[cp_long]} for this "
        "pilot table")
    return bound


async def stall_case(dut, runner, tables, config, samples, ready, what):
    """Reset, configure and stream one capture under an absolute ready pattern; return beats, status, start cycle."""
    await reset(dut)
    apb = Apb(dut)
    await configure(dut, apb, tables, config)
    valid, pairs = tp.stimulus(samples, BUILD_MASK)
    run_id = await runner.run((valid, pairs), ready, ready_default=1)
    expected_count = 192 * config.num_data
    await wait_beats(dut, expected_count, len(valid) + DRAIN_MARGIN, what)
    await quiet(dut, what)
    status = await apb.read_ok(REGS.REG_STATUS)
    return runner.beats(run_id), status, runner.start_cycle(run_id)


@cocotb.test()
async def stall_at_stated_bound(dut):
    """A stall of the stated bound loses nothing and one cycle more drops, at both CPs."""
    tables = model_tables()
    await start(dut)
    runner = Runner(dut, "stall")
    failures = []
    for cp_long in (0, 1):
        cp = 128 if cp_long else 64
        config = tp.settings(NUM_ANT, cp_long=cp_long, num_data=3)
        bound = stall_bound(cp_long, tables.pilot_bins)
        samples = tp.even(tp.packet_capture(tables, NUM_ANT, config, f"top/bound{cp}", tail=200))
        expected = tp.expected_single(samples, tables, config)

        # Find when the first symbol becomes visible with tready high
        beats, status, start_cycle = await stall_case(dut, runner, tables, config, samples, None, f"CP {cp} free run")
        assert beats, f"CP {cp}: no beats without a stall"

        # Go on after wrong payload, so that every stall case still reports its drop outcome
        problems = tp.compare_beats(beats, expected.beats)
        if problems:
            failures.append(f"CP {cp} free run: {problems[0]}")
            dut._log.error(failures[-1])

        # Index the ready pattern by cycle: entry i drives the cycle that ends at edge start + i + 1
        first_valid = beats[0].cycle - start_cycle - 1
        visible = first_valid - 2
        dut._log.info(f"CP {cp}: bound {bound}, first beat presented in pattern cycle {first_valid}")

        # Stall from the visible cycle, the first tvalid and mid-symbol
        any_start = STALL_BOUND[cp_long]
        cases = [("visible", visible, bound, False), ("visible", visible, bound + 1, True),
                 ("first tvalid", first_valid, any_start, False), ("first tvalid", first_valid, any_start + 1, True)]
        for name, begin, length, drop in cases:
            what = f"CP {cp} stall {length} from {name}"
            ready = [1] * begin + [0] * length
            beats, status, _ = await stall_case(dut, runner, tables, config, samples, ready, what)
            if drop:
                want = [dict(beat) for beat in expected.beats[:2 * 192]]
                want[-1]["early_end"] = True
            else:
                want = expected.beats
            problems = []
            if bool(status & REGS.STATUS_DROP) != drop:
                problems.append(f"DROP {'set' if status & REGS.STATUS_DROP else 'clear'}, expected "
                                f"{'set' if drop else 'clear'}")
            if len(beats) != len(want):
                problems.append(f"{len(beats)} beats, expected {len(want)}")
            problems += tp.compare_beats(beats, want)
            if problems:
                failures.append(f"{what}: {problems[0]}")
                dut._log.error(failures[-1])
            else:
                dut._log.info(f"{what}: {'dropped as stated' if drop else 'nothing lost'}")
    assert not failures, f"{len(failures)} stall cases wrong: " + "; ".join(failures)
    await check_assertions(dut)


@cocotb.test()
async def enable_cleared_mid_packet(dut):
    """Clearing enable in mid-packet stops output at a symbol edge under the early-end rule, and the next packet is clean."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=4)
    first = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/disable", packet=1))
    expected_first = tp.expected_single(first, tables, config)
    assert expected_first.packets and expected_first.packets[0].decision.ok, "the model did not receive the packet"
    stop = expected_first.packets[0].decision.start + 5 * config.period
    stop -= stop % 2
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    runner = Runner(dut, "disable")

    # Stop the input inside data symbol 3, then clear enable after the first symbol is out
    valid, pairs = tp.stimulus(first[:, :stop], BUILD_MASK)
    ready = tp.random_ready(len(valid) + DRAIN_MARGIN, np.random.default_rng(301), probability=0.5)
    run_id = await runner.run((valid, pairs), ready)
    seen = await wait_beats(dut, 192 + 40, len(valid) + DRAIN_MARGIN, "disable")
    assert seen >= 192 + 40, f"disable: only {seen} beats came out, the packet never reached the output"
    await apb.write_ok(REGS.REG_CTRL, 0)
    disable_cycle = int(dut.cycle.value)
    await ClockCycles(dut.clk, QUIET_CYCLES)
    state = await apb.read_ok(REGS.REG_STATE)
    assert state == 0, f"disable: STATE {state:#x}, expected idle"

    # Expect a prefix of whole symbols, its newest beat marked unless the loss was reported
    beats = runner.beats(run_id)
    assert beats and len(beats) % 192 == 0, f"disable: {len(beats)} beats delivered, not whole symbols"
    want = [dict(beat) for beat in expected_first.beats[:len(beats)]]
    status = await apb.read_ok(REGS.REG_STATUS)
    lost = bool(status & REGS.STATUS_EARLY_END_LOST)
    want[-1]["early_end"] = not lost
    fail_on_beats(beats, want, "disable")
    check_strobes(runner.events(run_id), 1, 1, "disable")
    dut._log.info(f"disable at cycle {disable_cycle}: {len(beats)} beats, early end "
                  f"{'reported lost' if lost else 'marked'}")

    # Enable again and receive a fresh packet
    second = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/disable", packet=2, tail=300))
    base = 2 * len(valid)
    expected = tp.expected_single(np.concatenate([np.zeros((NUM_ANT, base), second.dtype), second], axis=1),
                                  tables, config)
    await apb.write_ok(REGS.REG_CTRL, REGS.CTRL_ENABLE)
    run_id = await runner.run(tp.stimulus(second, BUILD_MASK))
    await wait_beats(dut, len(expected.beats), second.shape[1] // 2 + DRAIN_MARGIN, "after disable")
    await quiet(dut, "after disable")
    beats = runner.beats(run_id)
    fail_on_beats(beats, expected.beats, "after disable")
    assert len(beats) == len(expected.beats), f"after disable: {len(beats)} beats, model {len(expected.beats)}"
    await check_assertions(dut)


@cocotb.test()
async def reset_mid_packet(dut):
    """Reset while a packet streams out: output stops in reset, registers and tables clear, the next packet is clean."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=3)
    first = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/reset", packet=1, tail=1000))
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    runner = Runner(dut, "reset")
    run_id = await runner.run(tp.stimulus(first, BUILD_MASK))
    await wait_beats(dut, 100, first.shape[1] // 2 + DRAIN_MARGIN, "before reset")

    # Pull reset while beats flow and input continues
    dut.rst_n.value = 0
    reset_cycle = int(dut.cycle.value)
    await ClockCycles(dut.clk, 5)
    await RisingEdge(dut.clk)
    await Timer(100, unit="ps")
    dut.rst_n.value = 1
    release_cycle = int(dut.cycle.value)
    ident = await apb.read_ok(REGS.REG_ID)
    assert ident >> REGS.ID_MAGIC_SHIFT == REGS.ID_MAGIC, f"first read after reset: ID {ident:#x}"
    idle_run = await runner.run()
    await ClockCycles(dut.clk, QUIET_CYCLES)
    before = runner.beats(run_id)
    assert len(before) >= 100, f"reset: only {len(before)} beats before reset, the packet never reached the output"
    late = [b for b in before if b.cycle > reset_cycle] + runner.beats(idle_run)
    assert not late, f"reset: {len(late)} beats accepted at or after reset (cycle {reset_cycle})"
    for address in (REGS.REG_CTRL, REGS.REG_STATUS, REGS.REG_PILOT(0), REGS.REG_CNT(REGS.CNT_DETECT)):
        value = await apb.read_ok(address)
        assert value == 0, f"reset: {address:#05x} reads {value:#x} after reset"
    events = [e for e in runner.events(run_id) if e[0] > release_cycle] + runner.events(idle_run)
    assert not events, f"reset: strobes after reset (cycle {release_cycle}) with the receiver disabled: {events}"

    # Configure again and receive a fresh packet from sample 0
    second = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/reset", packet=2, tail=300))
    expected = tp.expected_single(second, tables, config)
    await configure(dut, apb, tables, config)
    await run_and_check(dut, apb, runner, second, expected, "after reset")
    await check_assertions(dut)


@cocotb.test()
async def refused_commit_keeps_old_set(dut):
    """After CP 128, Nc 48, back-off 64 is committed, CP 64 alone is refused and the next packet still runs at CP 128."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, cp_long=1, num_data=2, nc=48, backoff=64, length=256)
    samples = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/refused", tail=300))
    expected = tp.expected_single(samples, tables, config)
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    words = setting_words(config)
    await apb.write_ok(REGS.REG_PKT, words[REGS.REG_PKT] & ~REGS.PKT_CP_LONG)
    await apb.write_ok(REGS.REG_COMMIT, REGS.COMMIT_COMMIT)
    status = await apb.read_ok(REGS.REG_STATUS)
    assert status & REGS.STATUS_CFG_ERR, "CP 64 with Nc 48 and back-off 64 was accepted"
    await apb.write_ok(REGS.REG_STATUS, REGS.STATUS_CFG_ERR)
    await run_and_check(dut, apb, Runner(dut, "refused"), samples, expected, "old set kept")
    await check_assertions(dut)


@cocotb.test()
async def input_counters_and_state(dut):
    """Saturation counting per sample cycle, no counting while disabled, and the harness drives the ports as written."""
    rng = np.random.default_rng(401)
    cycles = 400
    parts = rng.integers(-1500, 1500, size=(cycles, NUM_ANT, 4))
    full = rng.random((cycles, NUM_ANT)) < 0.2
    for cycle, antenna in zip(*np.nonzero(full)):
        parts[cycle, antenna, rng.integers(0, 4)] = rng.choice([-2048, 2047])
    near = rng.random((cycles, NUM_ANT)) < 0.2
    for cycle, antenna in zip(*np.nonzero(near & ~full)):
        parts[cycle, antenna, rng.integers(0, 4)] = rng.choice([-2047, 2046])
    valid = np.where(rng.random(cycles) < 0.8, BUILD_MASK, 0)
    apb = await start(dut)
    runner = Runner(dut, "counters")

    # Stream while disabled, which must count nothing
    await runner.run((valid, parts))
    await ClockCycles(dut.clk, cycles + 10)
    for a in range(4):
        value = await apb.read_ok(REGS.REG_CNT(REGS.CNT_SAT(a)))
        assert value == 0, f"saturation counter {a} counted {value} while disabled"

    # Enable with the model's tables and stream again, sampling the ports on the way
    tables = model_tables()
    config = tp.settings(NUM_ANT)
    await configure(dut, apb, tables, config)
    await runner.run((valid, parts))
    for cycle in range(cycles):
        await ReadOnly()
        seen_valid = int(dut.ant_valid.value)
        assert seen_valid == int(valid[cycle]), f"harness drove valid {seen_valid:#x} in stimulus cycle {cycle}"
        if cycle % 37 == 0:
            for a in range(NUM_ANT):
                word = (int(dut.ant_data.value) >> (48 * a)) & ((1 << 48) - 1)
                want = sum((int(v) & 0xFFF) << (12 * k) for k, v in enumerate(parts[cycle, a]))
                assert word == want, f"harness drove antenna {a} pair {word:#014x}, expected {want:#014x}"
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 10)
    for a in range(4):
        want = int(np.sum(full[:, a] & (valid != 0))) if a < NUM_ANT else 0
        value = await apb.read_ok(REGS.REG_CNT(REGS.CNT_SAT(a)))
        assert value == want, f"saturation counter {a} reads {value}, expected {want}"
    mismatches = await apb.read_ok(REGS.REG_CNT(REGS.CNT_MISMATCH))
    assert mismatches == 0, f"valid mismatch counter {mismatches} with agreeing valids"

    # Clear one counter
    await apb.write_ok(REGS.REG_CNT_CLEAR, 1 << REGS.CNT_SAT(0))
    assert await apb.read_ok(REGS.REG_CNT(REGS.CNT_SAT(0))) == 0, "CNT_CLEAR left the saturation counter"
    state = await apb.read_ok(REGS.REG_STATE)
    assert state == STATE_SEARCH, f"STATE {state:#x} while enabled with no packet, expected search"
    dut._log.info("counters: saturation counted per sample cycle, harness ports checked")
    await check_assertions(dut)
