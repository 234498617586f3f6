"""Enable writes around detector events and windows in flight."""

import dataclasses
import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import top_packets as tp
from top_apb import Timed, accesses_at
from top_checks import (BUILD_MASK, DRAIN_MARGIN, QUIET_CYCLES, STATE_SEARCH, collect_beats, configure,
                        model_tables, table_words)
from top_env import NUM_ANT, REGS, Apb, Runner, check_assertions, start

try:
    from ck_model import enable as enabling
    from ck_model import timing
    from ck_model.seeds import named_rng
except ImportError:
    enabling = timing = named_rng = None

SHORT = 64
SHORT_SECTION = 16 * SHORT
LEAD = 300
REPEATS = 3
DRAIN = 1024
DETECT_LATENCY = 22

# Quiet pairs after each sweep point, past the drain and the resume
SETTLE_PAIRS = 1200

# Noise 20 dB below the nominal level between the disable and the next packet
QUIET_RMS = 512 / 10 / np.sqrt(2)

# Noise 10 dB below the nominal level, at detector settings that trigger and fall on it often
# (DET0 0x140204 and DET1 0x04800002)
BUSY_NOISE_RMS = 512 / np.sqrt(2) / 10 ** 0.5
BUSY_DETECT = {"plateau_frac": 4, "plateau_hold": 2, "confirm_frac": 20, "acc_len": 2, "fall_timeout": 1152}

# Noise of the aborted-search case, its CTRL writes and the sample distance of its two falls.
# Falls 1,065 samples apart put the metric stream on theta_s + P of the aborted search in the
# first cycle of the next search, where a stale check window would point.
ABORT_NOISE = "top/enable-check-window/51"
ABORT_NOISE_SAMPLES = 6600
ABORT_DISABLE = 1330
ABORT_ENABLE = 2655
ABORT_FALL_GAP = 1065

# Offsets of a full sweep and of the subset that runs in CI
FULL = os.environ.get("CK_ENABLE_SWEEP", "ci") == "full"


def require_model():
    tp.require_model()
    if enabling is None or not hasattr(enabling, "receive"):
        raise AssertionError("cannot compute expected values: ck_model.enable not importable")
    if timing is None or not hasattr(timing, "fine_timing"):
        raise AssertionError("cannot compute expected values: ck_model.timing not importable")
    if named_rng is None:
        raise AssertionError("cannot draw the stimulus: ck_model.seeds not importable")


def short_burst(tables, seed):
    """Three repeats of the short sequence after a silent lead, at the nominal level."""
    config = tp.reset_config(4)
    sent = tp.air.transmit(tables, 1, cp=64, lead=LEAD, seed=seed)
    burst = np.zeros(LEAD + REPEATS * SHORT, complex)
    burst[LEAD:] = np.asarray(sent.samples)[LEAD:LEAD + REPEATS * SHORT]
    return np.array([tp.channel.quantize(burst)] * NUM_ANT), config


def zeros(pairs):
    return np.zeros((NUM_ANT, 2 * pairs), complex)


def quiet_noise(pairs, seed):
    rng = np.random.default_rng(seed)
    noise = QUIET_RMS * (rng.standard_normal((NUM_ANT, 2 * pairs)) + 1j * rng.standard_normal((NUM_ANT, 2 * pairs)))
    return np.array([tp.channel.quantize(row) for row in noise])


def low_pattern(writes, end):
    """ENABLE level per cycle from the CTRL writes, low from each clearing write's next cycle."""
    level = {}
    enabled = True
    edges = sorted(writes) + [(end, None)]
    for (cycle, value), (following, _) in zip(edges, edges[1:]):
        enabled = bool(value)
        if not enabled:
            level.update({c: False for c in range(cycle + 1, following + 1)})
    return level


def model(samples, tables, config, writes):
    """The model's result with ENABLE following the writes until well past the capture."""
    require_model()
    end = samples.shape[1] // 2 + DRAIN_MARGIN
    return tp.rx.receive_packets(samples, tables, [config], enable=low_pattern(writes, end))


def trigger_pairs(result):
    return [sample // 2 for kind, sample in result.events if kind == "agc_freeze"]


def fall_cycles(result, config):
    hold = config.detect.plateau_hold
    return [enabling.leave_cycle(kind, sample, hold) for kind, sample in result.events if kind == "fall_valid"]


async def write_ctrl(dut, origin, writes, what, address=REGS.REG_CTRL, refused=()):
    """Write CTRL, or the register given, with each access phase in an exact model cycle; writes two or more
    cycles apart.

    A write is (cycle, value) or (cycle, value, address). The writes whose cycles are in refused must
    complete with pslverr, every other one without it.
    """
    places = [f"{entry[0]}:{entry[2] if len(entry) > 2 else address:#05x}" for entry in writes]
    dut._log.info(f"{what}: writes at model cycle:address {places}, refused at {sorted(refused)}")
    accesses = [Timed(entry[0], entry[2] if len(entry) > 2 else address, entry[1]) for entry in writes]

    # Check each write's pslverr as it completes
    def answered(answers):
        access = accesses[len(answers) - 1]
        error, _ = answers[-1]
        if access.cycle in refused:
            assert error == 1, f"{what}: write {access.address:#05x} at {access.cycle} accepted, pslverr expected"
        else:
            assert error == 0, f"{what}: write {access.address:#05x} at {access.cycle} refused"

    await accesses_at(dut, accesses, what, origin, answered)


def port_strobes(runner, run_id, origin):
    events = runner.events(run_id)
    return sorted((cycle - origin, name) for cycle, name, value in events
                  if value == 1 and name in ("agc_freeze", "agc_release"))


async def check_counters(apb, expected, what, state=0):
    counts = {REGS.CNT_DETECT: sum(1 for kind, _ in expected.events if kind == "agc_freeze"),
              REGS.CNT_FALSE_TRIG: sum(1 for kind, _ in expected.events if kind == "false_trig"),
              REGS.CNT_SYNC_FAIL: sum(1 for kind, _ in expected.events if kind == "sync_fail"),
              REGS.CNT_PACKET: sum(1 for packet, config in zip(expected.packets, expected.configs)
                                   if packet.decision.ok and len(packet.windows) == config.num_data + 2)}
    wrong = []
    for number, value in counts.items():
        seen = await apb.read_ok(REGS.REG_CNT(number))
        if seen != value:
            wrong.append(f"counter {number} reads {seen}, model {value}")
    seen = (await apb.read_ok(REGS.REG_STATE) & REGS.STATE_SEQ_MASK) >> REGS.STATE_SEQ_SHIFT
    if seen != state:
        wrong.append(f"STATE sequencer field {seen}, expected {state}")
    assert not wrong, f"{what}: " + "; ".join(wrong)


# Registers that only a fine-timing decision changes, and STATUS
DECISION_REGISTERS = (REGS.REG_RES_THETA1, REGS.REG_RES_THETA2, REGS.REG_RES_ESTIMATE, REGS.REG_RES_FAIL)


async def decision_view(apb):
    view = {address: await apb.read_ok(address) for address in DECISION_REGISTERS}
    view[REGS.REG_STATUS] = await apb.read_ok(REGS.REG_STATUS) & REGS.STATUS_SYNC_FAIL
    return view


async def check_registers(apb, words, what, label):
    """Read each register and compare it with the model's word."""
    wrong = []
    for address, value in words.items():
        reading = await apb.read_ok(address)
        if reading != value:
            wrong.append(f"{address:#05x} reads {reading:#x}, model {value:#x}")
    assert not wrong, f"{what}: {label} differ: " + "; ".join(wrong)


async def check_run(dut, apb, runner, run_id, origin, cycles, expected, config, what, final_state, received):
    """Compare a run's beats, gain strobes, counters, STATE and a received packet's results with the model."""
    want = [beat for _, beat in expected.stream]
    await collect_beats(dut, runner, run_id, want, cycles, what)
    while int(dut.cycle.value) < origin + cycles + QUIET_CYCLES:
        await ClockCycles(dut.clk, 64)

    # Compare the gain strobes with their cycles
    seen = port_strobes(runner, run_id, origin)
    assert seen == expected.strobes, f"{what}: strobes {seen}, model {expected.strobes}"
    await check_counters(apb, expected, what, final_state)
    if received is not None:
        await check_registers(apb, tp.result_registers(received, config), what, "results")
    await check_assertions(dut)
    dut._log.info(f"{what}: {len(seen)} strobes, {len(want)} beats, counters and STATE as the model")


async def run_case(dut, tables, config, samples, writes, what, final_state, results=True, unchanged_until=None):
    """Stream a capture with CTRL writes in exact cycles and compare strobes, beats, counters and STATE.

    unchanged_until, when given, is a model cycle up to which no decision may change its registers.
    """
    expected = model(samples, tables, config, writes)
    want = [beat for _, beat in expected.stream]
    dut._log.info(f"{what}: model strobes {expected.strobes}, {len(want)} beats, events {expected.events}")
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    runner = Runner(dut, what)
    before = await decision_view(apb)
    valid, pairs = tp.stimulus(samples, BUILD_MASK)
    run_id = await runner.run((valid, pairs))
    origin = runner.start_cycle(run_id) + 1
    await write_ctrl(dut, origin, writes, what)

    # Check that no decision acted between the run's start and the given cycle
    if unchanged_until is not None:
        while int(dut.cycle.value) < origin + unchanged_until:
            await ClockCycles(dut.clk, 16)
        after = await decision_view(apb)
        moved = [f"{address:#05x} {before[address]:#x} -> {after[address]:#x}" for address in before
                 if before[address] != after[address]]
        assert not moved, f"{what}: registers changed with no decision in the model: " + "; ".join(moved)
    received = [p for p in expected.packets if p.decision.ok and p.rearm is not None]
    last = received[-1] if results and received else None
    await check_run(dut, apb, runner, run_id, origin, len(valid), expected, config, what, final_state, last)
    return expected


@cocotb.test()
async def disable_after_trigger_freeze(dut):
    """ENABLE cleared 14 cycles after the pair that completes a trigger: no freeze, no count, STATE idle."""
    tables = model_tables()
    burst, config = short_burst(tables, "top/enable-trigger")
    samples = np.concatenate([burst, zeros(2400)], axis=1)
    found = model(samples, tables, config, [])
    t = trigger_pairs(found)[0]
    await run_case(dut, tables, config, samples, [(t + 14, 0)], "disable after trigger", 0)


@cocotb.test()
async def reenable_stale_trigger(dut):
    """ENABLE cleared 5 cycles after a trigger's pair and set 3 cycles later: quiet noise, then a packet as the model."""
    tables = model_tables()
    burst, config = short_burst(tables, "top/enable-stale")
    probe = np.concatenate([burst, zeros(64)], axis=1)
    t = trigger_pairs(model(probe, tables, config, []))[0]
    head = np.concatenate([burst[:, :2 * (t + 5)], zeros(64)], axis=1)[:, :2 * (t + 9)]
    packet = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/enable-stale", packet=1, lead=0, tail=600,
                                       snr_db=30.0, profile="awgn"))
    samples = np.concatenate([head, quiet_noise(10000, 11), packet], axis=1)
    expected = await run_case(dut, tables, config, samples, [(t + 5, 0), (t + 8, REGS.CTRL_ENABLE)],
                              "re-enable after a stale trigger", 1)
    assert expected.stream, "re-enable after a stale trigger: the model received no packet"


@cocotb.test()
async def reenable_stale_fall(dut):
    """ENABLE cleared 22 cycles before a packet's plateau fall leaves and set two cycles later, then a packet."""
    tables = model_tables()
    config = tp.reset_config(4)
    first = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/enable-fall", packet=1, snr_db=30.0,
                                      profile="awgn"))
    fall = fall_cycles(model(first, tables, config, []), config)[0]
    w = fall - DETECT_LATENCY
    second = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/enable-fall", packet=2, lead=0, tail=600,
                                       snr_db=30.0, profile="awgn"))
    samples = np.concatenate([first[:, :2 * (w + 1)], zeros(DRAIN + 600), second], axis=1)
    writes = [(w, 0), (w + 2, REGS.CTRL_ENABLE)]
    quiet_end = w + DRAIN + 400
    triggers = [p.trigger for p in model(samples, tables, config, writes).packets]
    assert triggers and triggers[0] > 2 * quiet_end, f"re-enable after a stale fall: the model's packets {triggers}"
    expected = await run_case(dut, tables, config, samples, writes, "re-enable after a stale fall", 1,
                              unchanged_until=quiet_end)
    assert expected.stream, "re-enable after a stale fall: the model received no packet"


@cocotb.test()
async def reenable_aborted_symbol(dut):
    """ENABLE cleared with data symbol 0's window in the units, set 3 cycles later: the next packet whole."""
    tables = model_tables()
    config = tp.reset_config(4)
    first = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/enable-window", packet=1, snr_db=30.0,
                                      profile="awgn"))
    end = LEAD + SHORT_SECTION + 4 * config.period + 150
    w = end // 2 + 60
    second = tp.even(tp.packet_capture(tables, NUM_ANT, config, "top/enable-window", packet=2, lead=0, tail=600,
                                       snr_db=30.0, profile="awgn"))
    samples = np.concatenate([first[:, :end], zeros(60 + 3 + 1000), second], axis=1)
    writes = [(w, 0), (w + 3, REGS.CTRL_ENABLE)]

    # Check that data symbol 0's window is issued before the disable and none of its beats arrives
    whole = model(samples, tables, config, []).packets[0]
    issued = [window.kind for window in whole.windows if window.issue <= w + 1]
    arrived = [beat for beat in whole.beats if beat["cycle"] <= w]
    assert issued == ["ls1", "ls2", "data"] and not arrived, (
        f"aborted symbol: the model issued {issued} and {len(arrived)} beats arrived before the disable")
    await run_case(dut, tables, config, samples, writes, "re-enable with an aborted symbol", 1)


def offset_packet(tables, seed, lead=LEAD):
    """A four-symbol packet at 30 dB and a 1 MHz carrier offset, the same on every antenna."""
    sent = tp.air.transmit(tables, 4, lead=lead, tail=600, seed=seed)
    row = tp.channel.receive(sent, profile="awgn", snr_db=30.0, offset_hz=1e6, seed=seed).samples[0]
    return np.array([row[:len(row) // 2 * 2]] * NUM_ANT)


def decision_words(decision):
    return {REGS.REG_RES_THETA1: int(decision.theta1) % tp.SIDX_MOD,
            REGS.REG_RES_THETA2: int(decision.theta2) % tp.SIDX_MOD,
            REGS.REG_RES_ESTIMATE: int(decision.estimate) % tp.SIDX_MOD,
            REGS.REG_RES_FAIL: int(decision.reason)}


def phase_zero_decision(samples, tables, config, expected, low_pairs, what):
    """The second packet's decision with the samples ahead of its origin left unturned, from the model.

    Fails unless the search starts ahead of the origin, so that the case
    depends on the rotation carried across the disable.
    """
    later = expected.packets[1]
    hold = config.detect.plateau_hold

    # Place the origin and the search among the pairs taken, which leave out those with ENABLE low
    skipped = 2 * len(low_pairs)
    kept = np.delete(samples, [2 * pair + n for pair in low_pairs for n in (0, 1)], axis=1)
    active = np.array([(config.ant_mask >> antenna) & 1 for antenna in range(NUM_ANT)])[:, None]
    acquisitions = [sample for kind, sample in expected.events if kind == "acq_valid"]
    assert len(acquisitions) == 2, f"{what}: the model's acquisitions {acquisitions}"
    origin = tp.rx.acquisition_origin(acquisitions[1] - skipped)
    fall = later.fall - skipped
    theta_s = fall + config.timing.search_offset
    assert theta_s < 2 * origin, f"{what}: the search starts at sample {theta_s}, not ahead of origin {2 * origin}"

    alone, _ = tp.rx.derotate.derotate(kept * active, 2 * origin, later.incr)
    late = tp.rx.opening_late(fall, hold, theta_s)
    other = timing.fine_timing(alone, tables.long_coef, fall, config.timing, late=late, origin=origin)
    return other, theta_s, 2 * origin


@cocotb.test()
async def reenable_search_before_origin(dut):
    """A packet at a 1 MHz offset, then ENABLE cleared and set two cycles later, the search resuming 240 pairs into
    the next packet's short section: the decision reads samples ahead of its origin, turned by the earlier rotation."""
    what = "resume with the search ahead of the origin"
    tables = model_tables()
    config = tp.reset_config(4)
    first = offset_packet(tables, "test/enable/history/first")
    second = offset_packet(tables, "test/enable/history/second", lead=0)
    w = 3000
    resume = w + DRAIN
    samples = np.concatenate([first, zeros(resume - 240 - first.shape[1] // 2), second], axis=1)
    writes = [(w, 0), (w + 2, REGS.CTRL_ENABLE)]

    # Check that the case depends on the rotation kept across the disable
    expected = model(samples, tables, config, writes)
    assert len(expected.packets) == 2, f"{what}: the model's packets {[p.trigger for p in expected.packets]}"
    earlier, later = expected.packets
    assert earlier.decision.ok and earlier.rearm < w and earlier.incr != 0, (
        f"{what}: first packet decision {earlier.decision}, re-arm {earlier.rearm}, increment {earlier.incr}")
    assert later.trigger >= 2 * resume, f"{what}: second trigger at sample {later.trigger}, resume pair {resume}"
    other, theta_s, origin = phase_zero_decision(samples, tables, config, expected, [w + 1, w + 2], what)
    want = decision_words(later.decision)
    dut._log.info(f"{what}: search from sample {theta_s}, origin at sample {origin}, decision {later.decision}, "
                  f"with phase zero ahead of the origin {other}")
    assert decision_words(other) != want, f"{what}: phase zero ahead of the origin gives the same registers"

    await run_case(dut, tables, config, samples, writes, what, 1, results=False)

    # Compare the second decision's result registers with the model
    await check_registers(Apb(dut), want, what, "decision results")
    dut._log.info(f"{what}: theta1, theta2, estimate and reason as the model")


def busy_noise(name, count):
    """Quantized white noise, the same on every antenna, then a silence that holds the last decision."""
    parts = named_rng(name).standard_normal((2, count)) * BUSY_NOISE_RMS
    row = tp.channel.quantize(parts[0] + 1j * parts[1])
    return np.concatenate([np.array([row] * NUM_ANT), zeros(DRAIN)], axis=1)


def busy_config():
    config = tp.reset_config(8)
    for name, value in BUSY_DETECT.items():
        setattr(config.detect, name, value)
    return config


@cocotb.test()
async def reenable_after_aborted_search(dut):
    """ENABLE cleared while a fine-timing search is open on noise and set after the drain, the next search opening
    with the metric stream on theta_s + P of the aborted one: strobes, counters and the next decision as the model."""
    what = "re-enable after an aborted search"
    require_model()
    tables = model_tables()
    config = busy_config()
    samples = busy_noise(ABORT_NOISE, ABORT_NOISE_SAMPLES)
    writes = [(ABORT_DISABLE, 0), (ABORT_ENABLE, REGS.CTRL_ENABLE)]
    hold = config.detect.plateau_hold

    # Check that the disable falls inside a search of the undisturbed capture
    clean = model(samples, tables, config, [])
    aborted = [p for p in clean.packets
               if enabling.leave_cycle("fall_valid", p.fall, hold) < ABORT_DISABLE < p.decided]
    assert len(aborted) == 1, f"{what}: no search of the model is open at cycle {ABORT_DISABLE}"
    first = aborted[0].fall
    theta_s = first + config.timing.search_offset

    # Check that the next search opens on a fall at the gap, counted in sample cycles, and reaches a decision
    expected = model(samples, tables, config, writes)
    skipped = 2 * (ABORT_ENABLE - ABORT_DISABLE)
    later = [p for p in expected.packets if p.fall >= 2 * (ABORT_ENABLE + 1)]
    assert later and later[0].decided is not None, f"{what}: the model opens no search after the resume"
    second = later[0].fall - skipped
    assert all(p.fall != first for p in expected.packets), f"{what}: the model decides the aborted search"
    assert second - first == ABORT_FALL_GAP, (
        f"{what}: falls at samples {first} and {second}, {second - first} apart, not {ABORT_FALL_GAP}")
    following = later[0]
    assert following.decision.reason != timing.REASON_LATE, f"{what}: the model opens the next search late"
    assert [p for p in expected.packets if p.decided is not None][-1] is following, (
        f"{what}: the model decides again after the next search")
    dut._log.info(f"{what}: fall at sample {first} opens a search from theta_s {theta_s}, aborted; next fall at "
                  f"sample {second}, {theta_s + config.period} = theta_s + P on the stream; {following.decision}")

    await run_case(dut, tables, config, samples, writes, what, 1)

    # Compare the next search's decision registers with the model
    await check_registers(Apb(dut), decision_words(following.decision), what, "decision results")
    dut._log.info(f"{what}: theta1, theta2, estimate and reason of the next search as the model")


def offsets(ci, full):
    return list(full) if FULL else list(ci)


def tiled(parts, length):
    """Segments padded with zeros to one length each, with each segment's first pair."""
    padded = [np.concatenate([part, zeros(length - part.shape[1] // 2)], axis=1) for part in parts]
    return np.concatenate(padded, axis=1), [n * length for n in range(len(parts))]


async def sweep(dut, tables, config, parts, points, length, what):
    """Run every sweep point in one capture: each segment has its own disable and the write that sets ENABLE."""
    samples, firsts = tiled(parts, length)
    writes = []
    for first, (disable, enable_at) in zip(firsts, points):
        writes += [(first + disable, 0), (first + enable_at, REGS.CTRL_ENABLE)]
    dut._log.info(f"{what}: {len(parts)} points of {length} pairs")
    await run_case(dut, tables, config, samples, writes, what, 1)


@cocotb.test()
async def sweep_disable_across_trigger(dut):
    """ENABLE cleared at each offset from a trigger's pair through its events' exit, set two cycles later."""
    tables = model_tables()
    burst, config = short_burst(tables, "top/enable-sweep-trigger")
    length = burst.shape[1] // 2 + SETTLE_PAIRS
    t = trigger_pairs(model(burst, tables, config, []))[0]
    chosen = offsets((0, 8, 16, 21, 22, 23, 24, 25), range(26))
    points = [(t + o, t + o + 2) for o in chosen]
    await sweep(dut, tables, config, [burst] * len(points), points, length, "disable across a trigger")


def packet_head(tables, config, seed):
    return tp.even(tp.packet_capture(tables, NUM_ANT, config, seed, packet=1, snr_db=30.0, profile="awgn"))


@cocotb.test()
async def sweep_disable_across_fall_and_decision(dut):
    """ENABLE cleared at offsets before a plateau fall leaves and around a decision, input cut at the disable."""
    tables = model_tables()
    config = tp.reset_config(4)
    packet = packet_head(tables, config, "top/enable-sweep-fall")
    clean = model(packet, tables, config, [])
    fall = fall_cycles(clean, config)[0]
    decision = clean.packets[0].decided
    disables = [fall - d for d in offsets((0, 1, 2, 12, 24), range(26))]
    disables += [decision + d for d in offsets((-1, 0, 1), range(-3, 4))]
    parts = [packet[:, :2 * (w + 1)] for w in disables]
    length = max(disables) + 1 + SETTLE_PAIRS
    dut._log.info(f"fall leaves in cycle {fall}, decision in cycle {decision}")
    await sweep(dut, tables, config, parts, [(w, w + 2) for w in disables], length,
                "disable across a fall and a decision")


@cocotb.test()
async def sweep_disable_across_window(dut):
    """ENABLE cleared around data symbol 0's issue and its beats' arrival, the packet's input running on."""
    tables = model_tables()
    config = tp.reset_config(4)
    packet = packet_head(tables, config, "top/enable-sweep-window")
    clean = model(packet, tables, config, []).packets[0]
    issue = clean.windows[2].issue
    arrival = clean.beats[0]["cycle"]
    committed = clean.beats[191]["cycle"]
    disables = [issue + d for d in offsets((-1, 1), (-2, -1, 0, 1, 2))]
    disables += [arrival + d for d in offsets((0,), (-1, 0, 1))]
    disables += [committed + d for d in offsets((-1, 0), (-2, -1, 0, 1, 2))]
    length = packet.shape[1] // 2 + SETTLE_PAIRS
    dut._log.info(f"data symbol 0 issued in cycle {issue}, its beats arrive from cycle {arrival} to {committed}")
    await sweep(dut, tables, config, [packet] * len(disables), [(w, w + 2) for w in disables], length,
                "disable across a window in flight")


MOVED_PILOT = 8
OTHER_PILOT = 3

# Table words that the drain's refused writes try
SHORT_WORD = 3
LONG_WORD = 17
QPSK_WORD = 9

# The access phase after the disable's comes two cycles later at the earliest, so w + 2 is the
# first drain cycle that a table write reaches.
FIRST_WRITE = 2


def output_cycle(window):
    """Cycle in which a window's first FFT pair reaches the bin store, from the model's latencies."""
    return window.issue + tp.rx.WINDOW_LATENCY + tp.rx.fft.LATENCY


def moved_pilot_tables(tables, pilot, moved_bin):
    """The model's tables with one pilot on another bin, its old bin carrying data."""
    bins = np.array(tables.pilot_bins)
    bins[pilot] = moved_bin if moved_bin < 256 else moved_bin - 512
    mask = np.zeros(512, bool)
    mask[np.mod(bins, 512)] = True
    data = np.array([b for b in tp.air.USED_BINS if b not in set(bins.tolist())])
    return dataclasses.replace(tables, pilot_bins=bins, pilot_mask=mask, data_bins=data)


def moved_word(words, pilot, moved_bin):
    return words[REGS.REG_PILOT(pilot)] & ~REGS.PILOT_BIN_MASK | moved_bin


def free_bin(tables, pilot):
    """The used bin above a pilot's, which carries data."""
    moved = int(tables.pilot_bins[pilot]) % 512 + 1
    assert not tables.pilot_mask[moved] and moved != 0, f"bin {moved} next to pilot {pilot} is not a data bin"
    return moved


async def check_words(apb, words, addresses, what, label):
    await check_registers(apb, {address: words[address] for address in addresses}, what, label)
    apb.dut._log.info(f"{what}: {label}: " + ", ".join(f"{address:#05x}" for address in addresses) + " as expected")


def same_first_stretch(before, after, enable_at, what):
    """Check that the pilot table leaves everything up to the resume alone, so one model run serves the capture."""
    early = [entry for entry in before.stream if entry[0] <= enable_at]
    assert early == [entry for entry in after.stream if entry[0] <= enable_at], (
        f"{what}: the moved pilot changes the beats before the resume")
    assert before.events == after.events and before.strobes == after.strobes, (
        f"{what}: the moved pilot changes the detector's events or the strobes")
    assert before.packets[0].changes == after.packets[0].changes, (
        f"{what}: the moved pilot changes the first packet's NCO corrections")
    late = [beat for _, beat in before.stream if beat["cycle"] > enable_at]
    assert late and late != [beat for _, beat in after.stream if beat["cycle"] > enable_at], (
        f"{what}: the second packet's beats do not depend on the moved pilot")


@cocotb.test()
async def table_writes_refused_in_drain(dut):
    """ENABLE cleared as data symbol 1's first FFT pair reaches the bin store. Writes to every table in the drain are
    refused and change nothing: pilot 8 moved from bin 12 to 13 as the bin store takes that symbol's bin 12, and other
    words from the first reachable drain cycle to the last. The pilot move is accepted after the drain, then ENABLE is
    set and a second packet, sent with the moved pilot, is received as the model."""
    what = "table writes in the drain"
    tables = model_tables()
    config = tp.reset_config(4)
    first = packet_head(tables, config, "top/enable-pilot-drain")
    clean = model(first, tables, config, []).packets[0]
    window = clean.windows[3]
    assert window.kind == "data" and window.index == 1, f"{what}: the model's fourth window is {window}"

    # Place the disable and the pilot move on the bin store's cycles
    # The cycles come from the model's FFT latency and output order, because the ports show neither.
    w = output_cycle(window)
    order = list(tp.rx.fft.bitrev(np.arange(tp.rx.fft.LANE_N), 8))
    pilot_bin = int(tables.pilot_bins[MOVED_PILOT]) % 512
    moved_bin = free_bin(tables, MOVED_PILOT)
    assert order.index(moved_bin) > order.index(pilot_bin), f"{what}: bin {moved_bin} leaves the FFT first"
    move = w + order.index(pilot_bin)

    # Try a word of every table in the drain, the last try in the drain's last cycle
    words = table_words(tables)
    short = REGS.REG_SHORT_COEF(SHORT_WORD)
    long = REGS.REG_LONG_COEF(LONG_WORD)
    qpsk = REGS.REG_LONG_QPSK(QPSK_WORD)
    pilot = REGS.REG_PILOT(MOVED_PILOT)
    other = REGS.REG_PILOT(OTHER_PILOT)
    tries = [(w + FIRST_WRITE, words[short] ^ 0xFFFFFFFF, short),
             (move, moved_word(words, MOVED_PILOT, moved_bin), pilot),
             (w + 300, words[long] ^ 0xFFFFFFFF, long),
             (w + 600, words[qpsk] ^ 0xFFFFFFFF, qpsk),
             (w + DRAIN, moved_word(words, OTHER_PILOT, free_bin(tables, OTHER_PILOT)), other)]
    accepted = (w + DRAIN + 2, moved_word(words, MOVED_PILOT, moved_bin), pilot)
    enable_at = w + DRAIN + 24
    after = dict(words)
    after[pilot] = accepted[1]

    # Send the second packet with the moved pilot once the receiver searches again
    moved_tables = moved_pilot_tables(tables, MOVED_PILOT, moved_bin)
    second = tp.even(tp.packet_capture(moved_tables, NUM_ANT, config, "top/enable-pilot-drain", packet=2, lead=0,
                                       tail=600, snr_db=30.0, profile="awgn"))
    gap = enable_at + 100 - first.shape[1] // 2
    samples = np.concatenate([first, zeros(gap), second], axis=1)
    writes = [(w, 0), (enable_at, REGS.CTRL_ENABLE)]
    expected = model(samples, moved_tables, config, writes)
    same_first_stretch(model(samples, tables, config, writes), expected, enable_at, what)
    later = expected.packets[-1]
    assert len(expected.packets) == 2 and later.decision.ok and len(later.windows) == config.num_data + 2, (
        f"{what}: the model did not receive the second packet whole")
    want = [beat for _, beat in expected.stream]
    dut._log.info(f"{what}: disable at {w}, pilot move at {move}, accepted at {accepted[0]}, enable at {enable_at}, "
                  f"model strobes {expected.strobes}, {len(want)} beats")

    apb = await start(dut)
    await configure(dut, apb, tables, config)
    runner = Runner(dut, what)
    valid, pairs = tp.stimulus(samples, BUILD_MASK)
    run_id = await runner.run((valid, pairs))
    origin = runner.start_cycle(run_id) + 1

    # Disable, then try each table in the drain and read the word back
    await write_ctrl(dut, origin, [writes[0], tries[0]], what, refused={tries[0][0]})
    await check_words(apb, words, [short], what, "read back after the first drain cycle's write")
    for cycle, value, address in tries[1:-1]:
        await write_ctrl(dut, origin, [(cycle, value, address)], what, refused={cycle})
        await check_words(apb, words, [address], what, f"read back after the write at {cycle}")

    # Write the drain's last cycle and the first one that a write reaches after it
    await write_ctrl(dut, origin, [tries[-1], accepted], what, refused={tries[-1][0]})
    await check_words(apb, after, [other, pilot, short, long, qpsk], what, "read back after the drain")
    dut._log.info(f"{what}: pilot {MOVED_PILOT} on bin {moved_bin} after the drain")
    await write_ctrl(dut, origin, [writes[1]], what)

    # Compare the stream, strobes, counters, STATE and results
    await check_run(dut, apb, runner, run_id, origin, len(valid), expected, config, what, 1, later)


@cocotb.test()
async def table_write_at_drain_end(dut):
    """ENABLE cleared on an idle receiver: table writes two cycles later and one cycle before the drain's last are
    refused, a write in the first cycle after the drain is accepted, and ENABLE is then set with the new table."""
    what = "table write at the drain's end"
    tables = model_tables()
    config = tp.reset_config(4)
    words = table_words(tables)
    long = REGS.REG_LONG_COEF(LONG_WORD)
    qpsk = REGS.REG_LONG_QPSK(QPSK_WORD)
    pilot = REGS.REG_PILOT(MOVED_PILOT)
    moved = moved_word(words, MOVED_PILOT, free_bin(tables, MOVED_PILOT))
    after = dict(words)
    after[pilot] = moved

    apb = await start(dut)
    await configure(dut, apb, tables, config)
    origin = int(dut.cycle.value)
    w = 16

    # Disable, try a word in the first cycle that a write reaches and read it back
    await write_ctrl(dut, origin, [(w, 0), (w + FIRST_WRITE, words[long] ^ 0xFFFFFFFF, long)], what,
                     refused={w + FIRST_WRITE})
    await check_words(apb, words, [long], what, "read back after the drain's first write")

    # Try the cycle before the drain's last, then write the first cycle after it
    tries = [(w + DRAIN - 1, words[qpsk] ^ 0xFFFFFFFF, qpsk), (w + DRAIN + 1, moved, pilot)]
    await write_ctrl(dut, origin, tries, what, refused={w + DRAIN - 1})
    await check_words(apb, after, [qpsk, pilot, long], what, "read back after the drain")

    # Set ENABLE with the moved pilot and see the receiver search
    await write_ctrl(dut, origin, [(w + DRAIN + 32, REGS.CTRL_ENABLE)], what)
    ctrl = await apb.read_ok(REGS.REG_CTRL)
    state = await apb.read_ok(REGS.REG_STATE)
    assert ctrl == REGS.CTRL_ENABLE and state == STATE_SEARCH, (
        f"{what}: CTRL {ctrl:#x} and STATE {state:#x} after enable, expected {REGS.CTRL_ENABLE:#x} and "
        f"{STATE_SEARCH:#x}")
    await check_assertions(dut)
    dut._log.info(f"{what}: refused at w + {FIRST_WRITE} and w + {DRAIN - 1}, accepted at w + {DRAIN + 1}, "
                  f"receiver searching")
