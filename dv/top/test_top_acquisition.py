"""Late triggers and held tones through the whole receiver."""

import dataclasses

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import top_packets as tp
from test_top_corners import NUM_DATA, MODULATION, reset_settings
from top_checks import configure, model_tables, run_and_check
from top_env import NUM_ANT, REGS, Runner, check_assertions, start

try:
    from ck_model import measure, timing
except ImportError:
    measure = timing = None

SNR_DB = 25.0
OFFSET_HZ = 1.5e6
LEAD = 1200
TAIL = 300

# Silence the head of a late packet's short section, so that it triggers near S0 + 512
SHORT_CUT = 370
LATE_BACKOFF_CP128 = 64

# A tone at -fs/16 repeats every 16 samples and passes the confirm at its reset threshold
TONE_HZ = -71.875e6
TONE_LEAD = 300
TONE_SAMPLES = 1360
OLD_FALL_TIMEOUT = 2048

# A tone at 10 MHz holds the plateau but stays below the reset confirm fraction
CONFIRM_TONE_HZ = 10e6
CONFIRM_TONE_SAMPLES = 800

# Packet starts after the tone's trigger that the model loses, at 1,152 and at 2,048
LOSS_FIRST = 486
LOSS_LAST = 1099
LOSS_LAST_OLD = 1995


def received(expected):
    return [p for p in expected.packets if p.decision.ok and len(p.symbols) == NUM_DATA]


def capture(tables, config, seed, cut=0, lead=LEAD, tail=TAIL):
    """One packet through the indoor channel, with the head of its short section silenced."""
    cp = 128 if config.cp_long else 64
    sent = tp.air.transmit(tables, NUM_DATA, cp=cp, modulation=MODULATION, seed=seed, lead=lead, tail=tail)
    if cut:
        samples = sent.samples.copy()
        samples[sent.short_start:sent.short_start + cut] = 0
        sent = dataclasses.replace(sent, samples=samples)
    taken = tp.channel.receive(sent, num_ant=NUM_ANT, profile="indoor", snr_db=SNR_DB, offset_hz=OFFSET_HZ,
                               seed=seed)
    return sent, tp.even(taken.samples)


def decision_registers(packet):
    """Result registers that a decision sets, from the model's packet record."""
    decision = packet.decision
    return {
        REGS.REG_RES_COARSE: int(packet.angle) & 0xFFFF,
        REGS.REG_RES_THETA1: int(decision.theta1) % tp.SIDX_MOD,
        REGS.REG_RES_THETA2: int(decision.theta2) % tp.SIDX_MOD,
        REGS.REG_RES_ESTIMATE: int(decision.estimate) % tp.SIDX_MOD,
        REGS.REG_RES_FAIL: int(decision.reason),
    }


async def watch_sync_failure(dut, apb, limit, addresses, seen):
    """Poll STATUS until the sync failure shows, then read the decision's result registers."""
    start_cycle = int(dut.cycle.value)
    while int(dut.cycle.value) < start_cycle + limit:
        status = await apb.read_ok(REGS.REG_STATUS)
        if status & REGS.STATUS_SYNC_FAIL:
            seen["cycle"] = int(dut.cycle.value) - start_cycle
            for address in addresses:
                seen[address] = await apb.read_ok(address)
            return
        await ClockCycles(dut.clk, 4)


async def late_trigger_case(dut, cp_long):
    assert NUM_ANT == 1, f"the acquisition corners run on the one-antenna build, this one has {NUM_ANT}"
    assert timing is not None, "cannot compute expected values: ck_model.timing not importable"
    what = f"late trigger CP {128 if cp_long else 64}"
    tables = model_tables()
    config = reset_settings()
    config.cp_long = cp_long

    # Raise the back-off at CP 128, where the reset one keeps the window after any origin the plateau allows
    if cp_long:
        config.timing.backoff = LATE_BACKOFF_CP128

    # Silence the head of packet A's short section, then send packet B whole
    seed = f"top/acquisition/late/{cp_long}"
    sent, late = capture(tables, config, seed, cut=SHORT_CUT)
    _, normal = capture(tables, config, seed + "/next")
    samples = np.concatenate([late, normal], axis=1)

    # Predict a LATE failure from the origin and a normal packet after it
    expected = tp.expected_single(samples, tables, config)
    dut._log.info(f"{what}: model events {expected.events}")
    assert len(expected.packets) == 2, f"{what}: the model decided {len(expected.packets)} packets, expected 2"
    failed, after = expected.packets
    origin = tp.rx.acquisition_origin(failed.trigger + config.detect.acc_len)
    theta_s = failed.fall + config.timing.search_offset
    dut._log.info(f"{what}: trigger at S0 + {failed.trigger - sent.short_start}, origin sample "
                  f"S0 + {2 * origin - sent.short_start}, window start S0 + {failed.decision.start - sent.short_start}")
    assert failed.decision.reason == timing.REASON_LATE, f"{what}: model reason {failed.decision.reason}, expected LATE"
    assert not tp.rx.opening_late(failed.fall, config.detect.plateau_hold, theta_s), (
        f"{what}: the opening deadline already fails the decision")
    assert timing.start_before_origin(failed.decision.start, origin), f"{what}: window start not before the origin"
    assert expected.sync_failures == 1 and received(expected) == [after], f"{what}: the model lost the next packet"

    # Stream both, read the failure's results as it happens, and compare everything after the run
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    seen = {}
    addresses = list(decision_registers(failed))
    watcher = cocotb.start_soon(watch_sync_failure(dut, apb, after.trigger // 2, addresses, seen))
    runner = Runner(dut, what.replace(" ", "_"))
    await run_and_check(dut, apb, runner, samples, expected, what)
    await watcher
    assert "cycle" in seen, f"{what}: no sync failure in STATUS before the next packet's trigger"
    wrong = [f"{address:#05x} reads {seen[address]:#x}, model {value:#x}"
             for address, value in decision_registers(failed).items() if seen[address] != value]
    assert not wrong, f"{what}: results of the failed decision differ: " + "; ".join(wrong)
    dut._log.info(f"{what}: sync failure seen in cycle {seen['cycle']} of the run with reason LATE, "
                  f"next packet received bit for bit")
    await check_assertions(dut)


@cocotb.test()
async def late_trigger_cp64(dut):
    """A trigger late in the short section puts the origin after the LS1 window: LATE, then a normal packet."""
    await late_trigger_case(dut, 0)


@cocotb.test()
async def late_trigger_cp128(dut):
    """The same late trigger at CP 128 with a back-off of 64: LATE, then a normal packet."""
    await late_trigger_case(dut, 1)


def tone_then_packet_capture(tables, config, seed, tone_samples=TONE_SAMPLES, tone_hz=TONE_HZ):
    """A tone after a silent lead, with the packet right behind it."""
    sent, packet = capture(tables, config, seed, lead=0)
    n = np.arange(tone_samples)
    tone = sent.rms * np.exp(2j * np.pi * tone_hz / tp.air.SAMPLE_RATE * n)
    tone = np.concatenate([np.zeros(TONE_LEAD, complex), tone])
    noisy = tp.channel.add_noise(tone, SNR_DB, sent.rms, np.random.default_rng(3))
    held = tp.channel.quantize(noisy)[None, :]
    return tp.even(np.concatenate([held, packet], axis=1))


@cocotb.test()
async def tone_then_packet(dut):
    """A tone at -71.875 MHz (-fs/16) holds the detector in the fall state, and the packet after it is received.

    The tone's trigger is abandoned at the 1,152-sample fall timeout and the
    packet starts 1,230 samples after that trigger, in the re-trigger's
    accumulation. At the old timeout of 2,048 the detector would still wait
    for the fall and the packet would be lost. In the model a packet that
    starts between 486 and 1,099 samples after the tone's trigger is still
    lost at 1,152 (a window of 614 samples, against 486 to 1,995 at 2,048),
    and the window returns every 1,184 samples while the tone lasts. Five
    starts inside each window, 487 to 491, still get through.
    """
    assert NUM_ANT == 1, f"the acquisition corners run on the one-antenna build, this one has {NUM_ANT}"
    what = "tone then packet"
    assert measure is not None, "cannot compute expected values: ck_model.measure not importable"
    tables = model_tables()
    config = reset_settings()
    samples = tone_then_packet_capture(tables, config, "top/acquisition/tone")

    # Expect the tone abandoned at the fall timeout and the packet received
    expected = tp.expected_single(samples, tables, config)
    dut._log.info(f"{what}: model events {expected.events}")
    trigger = expected.events[0][1]
    assert expected.events[:3] == [("agc_freeze", trigger), ("acq_valid", trigger + config.detect.acc_len),
                                   ("false_trig", trigger + config.detect.fall_timeout)], (
        f"{what}: the tone is not abandoned at the fall timeout")
    assert len(received(expected)) == 1 and expected.sync_failures == 0, f"{what}: the model lost the packet"

    # Check in the model that the old fall timeout loses the packet
    old = reset_settings()
    old.detect.fall_timeout = OLD_FALL_TIMEOUT
    before = tp.expected_single(samples, tables, old)
    assert not received(before), f"{what}: the packet also gets through at a fall timeout of {OLD_FALL_TIMEOUT}"
    dut._log.info(f"{what}: tone trigger at sample {trigger}, packet at {TONE_LEAD + TONE_SAMPLES}; "
                  f"at {OLD_FALL_TIMEOUT} the model loses it with events {before.events}")

    # Check the edges of the loss window in the model at both timeouts
    for settings, last_lost in ((config, LOSS_LAST), (old, LOSS_LAST_OLD)):
        for offset, lost in ((LOSS_FIRST - 1, False), (LOSS_FIRST, True), (last_lost, True), (last_lost + 1, False)):
            edge = tone_then_packet_capture(tables, settings, "top/acquisition/tone", trigger + offset - TONE_LEAD)
            outcome = not received(tp.expected_single(edge, tables, settings))
            assert outcome == lost, (f"{what}: at a fall timeout of {settings.detect.fall_timeout} a packet "
                                     f"{offset} samples after the trigger is {'lost' if outcome else 'received'}")
    dut._log.info(f"{what}: the model loses a packet {LOSS_FIRST} to {LOSS_LAST} samples after the tone's trigger, "
                  f"{LOSS_FIRST} to {LOSS_LAST_OLD} at {OLD_FALL_TIMEOUT}")

    # Check the fall timeout's reset value before the settings are written
    apb = await start(dut)
    word = await apb.read_ok(REGS.REG_DET1)
    reset_timeout = (word & REGS.DET1_FALL_TIMEOUT_MASK) >> REGS.DET1_FALL_TIMEOUT_SHIFT
    assert reset_timeout == measure.RESET_FALL_TIMEOUT, (
        f"{what}: FALL_TIMEOUT resets to {reset_timeout}, expected {measure.RESET_FALL_TIMEOUT}")
    assert config.detect.fall_timeout == measure.RESET_FALL_TIMEOUT, f"{what}: settings not at the reset timeout"

    # Stream it and compare beats, strobes and results
    await configure(dut, apb, tables, config)
    runner = Runner(dut, what.replace(" ", "_"))
    await run_and_check(dut, apb, runner, samples, expected, what)
    await check_assertions(dut)


@cocotb.test()
async def tone_without_confirm_then_packet(dut):
    """A tone at 10 MHz holds the plateau through the accumulation and fails the confirm, and the packet is received."""
    assert NUM_ANT == 1, f"the acquisition corners run on the one-antenna build, this one has {NUM_ANT}"
    what = "tone without confirm"
    tables = model_tables()
    config = reset_settings()
    samples = tone_then_packet_capture(tables, config, "top/acquisition/confirm", CONFIRM_TONE_SAMPLES,
                                       CONFIRM_TONE_HZ)

    # Expect the tone abandoned at the end of its accumulation, while it still holds the plateau
    expected = tp.expected_single(samples, tables, config)
    dut._log.info(f"{what}: model events {expected.events}")
    trigger = expected.events[0][1]
    abandon = trigger + config.detect.acc_len
    assert expected.events[:2] == [("agc_freeze", trigger), ("false_trig", abandon)], (
        f"{what}: the tone is not abandoned at the end of its accumulation")
    assert abandon < TONE_LEAD + CONFIRM_TONE_SAMPLES, f"{what}: the tone ends before its accumulation does"
    assert len(received(expected)) == 1 and expected.sync_failures == 0, f"{what}: the model lost the packet"

    # Stream it and compare beats, strobes and results
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    await run_and_check(dut, apb, Runner(dut, what.replace(" ", "_")), samples, expected, what)
    await check_assertions(dut)
