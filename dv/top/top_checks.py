"""Receiver setup and comparisons shared by the top-level packet tests."""

import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge, Timer

import top_packets as tp
from top_env import NUM_ANT, REGS, Runner, start

BUILD_MASK = (1 << NUM_ANT) - 1
STATE_SEARCH = 1 << REGS.STATE_SEQ_SHIFT | REGS.STATE_ENABLED
STATE_RUN = 4 << REGS.STATE_SEQ_SHIFT | REGS.STATE_ENABLED
DRAIN_MARGIN = 4000
QUIET_CYCLES = 300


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
        REGS.REG_SMOOTH_THR: config.chest.smooth_thr[0] << REGS.SMOOTH_THR1_SHIFT
        | config.chest.smooth_thr[1] << REGS.SMOOTH_THR2_SHIFT,
        REGS.REG_DET0: config.detect.plateau_frac << REGS.DET0_PLATEAU_FRAC_SHIFT
        | config.detect.plateau_hold << REGS.DET0_PLATEAU_HOLD_SHIFT
        | config.detect.confirm_frac << REGS.DET0_CONFIRM_FRAC_SHIFT,
        REGS.REG_DET1: config.detect.acc_len << REGS.DET1_ACC_LEN_SHIFT
        | config.detect.fall_timeout << REGS.DET1_FALL_TIMEOUT_SHIFT,
    }
    words.update(tap_words(config.chest.smooth_taps))
    return words


def tap_words(taps):
    """Register words of every smoothing window, indexed [set][half-width][tap]."""
    taps = np.asarray(taps)
    return {REGS.tap_address(s, h, j): int(taps[s, h, j]) & REGS.SMOOTH_TAP_MASK
            for s in range(taps.shape[0]) for h in range(taps.shape[1]) for j in range(taps.shape[2])}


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


async def check_results(apb, expected, what, drops=0, mismatches=0):
    """Compare result registers, counters and status bits with the model."""
    last = [p for p in expected.packets if p.decision.ok][-1]
    wrong = []
    for address, value in tp.result_registers(last, expected.configs[-1]).items():
        seen = await apb.read_ok(address)
        if seen != value:
            wrong.append(f"{address:#05x} reads {seen:#x}, model {value:#x}")
    counters = {REGS.CNT_DETECT: expected.detections, REGS.CNT_FALSE_TRIG: expected.false_triggers,
                REGS.CNT_SYNC_FAIL: expected.sync_failures, REGS.CNT_PACKET: packets_issued(expected),
                REGS.CNT_DROP: drops, REGS.CNT_MISMATCH: mismatches, REGS.CNT_ALIGN_OVERRUN: expected.overruns}
    for n, value in counters.items():
        seen = await apb.read_ok(REGS.REG_CNT(n))
        if seen != value:
            wrong.append(f"counter {n} reads {seen}, model {value}")
    status = await apb.read_ok(REGS.REG_STATUS)
    overflow = any(any(p.overflow) for p in expected.packets if p.decision.ok)
    want = {REGS.STATUS_DETECT: True, REGS.STATUS_PKT_DONE: True, REGS.STATUS_SYNC_FAIL: expected.sync_failures > 0,
            REGS.STATUS_FALSE_TRIG: expected.false_triggers > 0, REGS.STATUS_FFT_OVF: overflow,
            REGS.STATUS_DROP: drops > 0, REGS.STATUS_VALID_MISMATCH: mismatches > 0, REGS.STATUS_CFG_ERR: False,
            REGS.STATUS_ALIGN_OVERRUN: expected.overruns > 0}
    for bit, value in want.items():
        if bool(status & bit) != value:
            wrong.append(f"STATUS bit {bit:#x} is {bool(status & bit)}, model {value}")
    assert not wrong, f"{what}: {len(wrong)} results differ: " + "; ".join(wrong)


async def collect_beats(dut, runner, run_id, want, cycles, what):
    """Wait for the wanted beats after a run of cycles, check that no more follow and compare them."""
    await wait_beats(dut, len(want), cycles + DRAIN_MARGIN, what)
    await quiet(dut, what)
    beats = runner.beats(run_id)
    fail_on_beats(beats, want, what)
    assert len(beats) == len(want), f"{what}: {len(beats)} beats, model {len(want)}"
    return beats


async def run_and_check(dut, apb, runner, samples, expected, what, gaps=None, ready=None, seed=0, stimulus=None,
                        mismatches=0):
    """Stream a capture, wait for every expected beat and compare beats, strobes and results.

    stimulus, when given, replaces the per-cycle valids and pairs made from samples.
    """
    valid, pairs = stimulus if stimulus is not None else tp.stimulus(samples, BUILD_MASK, gaps)
    ready_cycles = len(valid) + DRAIN_MARGIN if ready == "random" else 0
    pattern = tp.random_ready(ready_cycles, np.random.default_rng(seed)) if ready_cycles else None
    run_id = await runner.run((valid, pairs), pattern)
    dut._log.info(f"{what}: model expects {len(expected.beats)} beats from {len(expected.packets)} packets")
    beats = await collect_beats(dut, runner, run_id, expected.beats, len(valid), what)
    entered = packets_entered(expected, samples.shape[1])
    check_strobes(runner.events(run_id), expected.detections,
                  expected.false_triggers + expected.sync_failures + entered, what)
    await check_results(apb, expected, what, mismatches=mismatches)
    dut._log.info(f"{what}: {len(beats)} beats, strobes and results match the model")
    return run_id


async def run_with_commit_after_trigger(dut, tables, samples, expected, first, second, seed, what, first_marks,
                                        last_marks=None, stimulus=None):
    """Stream back-to-back packets, commit the second settings once the first has triggered, compare with the model.

    stimulus, when given, replaces the per-cycle valids and pairs made from samples.
    """
    apb = await start(dut)
    await configure(dut, apb, tables, first)
    runner = Runner(dut, what)
    valid, pairs = stimulus if stimulus is not None else tp.stimulus(samples, BUILD_MASK)
    pattern = tp.random_ready(len(valid) + DRAIN_MARGIN, np.random.default_rng(seed))
    run_id = await runner.run((valid, pairs), pattern)

    # Commit the second packet's settings once the first has triggered
    for _ in range(len(valid)):
        await RisingEdge(dut.clk)
        if int(dut.agc_freeze.value):
            break
    assert int(dut.agc_freeze.value), f"{what}: the first packet never triggered"
    await commit(apb, second)
    dut._log.info(f"{what}: second packet's settings committed after the first trigger")

    beats = await collect_beats(dut, runner, run_id, expected.beats, len(valid), what)
    firsts = [b.index for b in beats if b.pkt_first]
    lasts = [b.index for b in beats if b.pkt_last]
    assert firsts == first_marks and (last_marks is None or lasts == last_marks), (
        f"{what}: packet marks at {firsts} and {lasts}")
    check_strobes(runner.events(run_id), expected.detections,
                  expected.false_triggers + expected.sync_failures + packets_entered(expected, samples.shape[1]),
                  what)
    await check_results(apb, expected, what)


async def release_reset(dut, cycles=5):
    """Pull reset in the current cycle and release it just after a rising edge; return both cycle numbers."""
    dut.rst_n.value = 0
    reset_cycle = int(dut.cycle.value)
    await ClockCycles(dut.clk, cycles)
    await RisingEdge(dut.clk)
    await Timer(100, unit="ps")
    dut.rst_n.value = 1
    return reset_cycle, int(dut.cycle.value)


async def reset_alone(dut, apb, what):
    """Reset an enabled receiver with no traffic and write and read in the first cycle after it."""
    state = await apb.read_ok(REGS.REG_STATE)
    assert state == STATE_SEARCH, f"{what}: STATE {state:#x} before the idle reset, expected search"
    await release_reset(dut, 3)

    # Write in the first cycle after reset, then read it back
    await apb.write_ok(REGS.REG_IRQ_EN, REGS.STATUS_DROP)
    irq_enable = await apb.read_ok(REGS.REG_IRQ_EN)
    assert irq_enable == REGS.STATUS_DROP, f"{what}: IRQ_EN reads {irq_enable:#x} after a write in the first cycle"
    for address in (REGS.REG_CTRL, REGS.REG_STATE, REGS.REG_STATUS, REGS.REG_PILOT(0)):
        value = await apb.read_ok(address)
        assert value == 0, f"{what}: {address:#05x} reads {value:#x} after the idle reset"
    await apb.write_ok(REGS.REG_IRQ_EN, 0)
    dut._log.info(f"{what}: idle reset cleared the receiver, first-cycle write and read completed")


async def reset_in_traffic(dut, apb, runner, stimulus, total_cycles, what, min_beats=100):
    """Reset while beats flow and input continues: nothing leaves after reset and registers clear."""
    run_id = await runner.run(stimulus)
    await wait_beats(dut, min_beats, total_cycles + DRAIN_MARGIN, f"{what} before reset")
    reset_cycle, release_cycle = await release_reset(dut)

    # Read in the first cycle after reset
    ident = await apb.read_ok(REGS.REG_ID)
    assert ident >> REGS.ID_MAGIC_SHIFT == REGS.ID_MAGIC, f"{what}: first read after reset: ID {ident:#x}"
    idle_run = await runner.run()
    await ClockCycles(dut.clk, QUIET_CYCLES)
    before = runner.beats(run_id)
    assert len(before) >= min_beats, (
        f"{what}: only {len(before)} beats before reset, the packet never reached the output")
    late = [b for b in before if b.cycle > reset_cycle] + runner.beats(idle_run)
    assert not late, f"{what}: {len(late)} beats accepted at or after reset (cycle {reset_cycle})"
    for address in (REGS.REG_CTRL, REGS.REG_STATUS, REGS.REG_PILOT(0), REGS.REG_CNT(REGS.CNT_DETECT)):
        value = await apb.read_ok(address)
        assert value == 0, f"{what}: {address:#05x} reads {value:#x} after reset"
    events = [e for e in runner.events(run_id) if e[0] > release_cycle] + runner.events(idle_run)
    assert not events, f"{what}: strobes after reset (cycle {release_cycle}) with the receiver disabled: {events}"
    dut._log.info(f"{what}: reset at cycle {reset_cycle} after {len(before)} beats, nothing left after it")


async def reset_alone_then_mid_packet(dut, tables, config, capture, gaps=(), seed=0):
    """Reset alone and while a packet streams out, then receive a fresh packet and compare it with the model."""
    first = tp.even(tp.packet_capture(tables, NUM_ANT, config, capture, packet=1, tail=1000))
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    await reset_alone(dut, apb, "idle reset")
    await configure(dut, apb, tables, config)
    runner = Runner(dut, "reset")
    stimulus = tp.gapped(first, BUILD_MASK, gaps, seed) if gaps else tp.stimulus(first, BUILD_MASK)
    await reset_in_traffic(dut, apb, runner, stimulus, len(stimulus[0]), "reset")

    # Configure again and receive a fresh packet from sample 0
    second = tp.even(tp.packet_capture(tables, NUM_ANT, config, capture, packet=2, tail=300))
    expected = tp.expected_single(second, tables, config)
    await configure(dut, apb, tables, config)
    await run_and_check(dut, apb, runner, second, expected, "after reset")
