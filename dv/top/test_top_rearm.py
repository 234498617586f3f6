"""Detector re-arm through the whole receiver, with and without input gaps before it."""

import cocotb
import numpy as np

import top_packets as tp
from test_top_acquisition import decision_registers, watch_sync_failure
from top_checks import BUILD_MASK, configure, model_tables, run_and_check, run_with_commit_after_trigger
from top_env import NUM_ANT, Runner, check_assertions, start

try:
    from ck_model import timing
except ImportError:
    timing = None

LEAD = 300
TAIL = 300
SHORT_PAIRS = 512

# Pairs from the pair that completes a decision to the detector's resume pair
S_RESUME = 46
C_RESUME = 38

# Start the next packet early enough that its plateau is already held at the packet-end resume pair
NEXT_OVERLAP = 256

# Attenuation of a weak LS2, far below the reset peak fraction
WEAK_LS2_DIVISOR = 8

# Gap offsets before the resume pair and gap lengths in cycles
REARM_GAPS = ((44, 1), (30, 60), (12, 10), (3, 2))

# A packet of more than 2^14 pairs, so that its two resume pair terms lie more than half the pair index space
# apart, and the short packet behind it
PIDX_MOD = 1 << 15
LONG_SYMBOLS = 60
NEXT_SYMBOLS = 3


def failed_then_packet(tables, config, seed):
    """Packet A with LS2 in the sign of LS1, cut after LS2, and packet B right behind it."""
    a = tp.even(tp.packet_capture(tables, NUM_ANT, config, seed, packet=1, lead=LEAD))
    ls2 = LEAD + 2 * SHORT_PAIRS + config.period
    cut = ls2 + config.period
    a = np.array(a[:, :cut], dtype=complex)
    a[:, ls2:cut] = -a[:, ls2:cut]
    b = tp.packet_capture(tables, NUM_ANT, config, seed, packet=2, lead=0, tail=TAIL)
    return tp.even(np.concatenate([a, b], axis=1))


def short_then_packet(tables, config, seed):
    """A one-symbol packet whose last NEXT_OVERLAP samples are replaced by the start of the next packet."""
    a = tp.even(tp.packet_capture(tables, NUM_ANT, config, seed, packet=1, lead=LEAD))
    b = tp.packet_capture(tables, NUM_ANT, config, seed, packet=2, lead=0, tail=TAIL)
    return tp.even(np.concatenate([a[:, :a.shape[1] - NEXT_OVERLAP], b], axis=1))


def failure_resume(packet, config):
    """Resume pair after a sync failure, from the pairs that complete the decision."""
    settings = config.timing
    m_s = ((packet.decision.theta1 + config.period + settings.tol) >> 1) + max(1, settings.nc) // 2 + 256
    m_c = ((packet.decision.p1 + config.period) >> 1) + 256
    return max(m_s + S_RESUME, m_c + C_RESUME)


def end_resume(packet, config):
    """Resume pair after the packet's last sample, from its re-arm index and its decision."""
    return max((packet.end - 1) // 2 + 2, failure_resume(packet, config) + config.num_data + 2)


def gaps_before(resume):
    return [(resume - offset, length) for offset, length in REARM_GAPS]


async def rearm_run(dut, tables, config, samples, expected, resume, what, seed, gaps):
    """Stream the capture, with gaps or without, and compare with the model's output for the samples."""
    label = f"{what}, {len(gaps)} gaps" if gaps else f"{what}, no gaps"
    dut._log.info(f"{label}: resume pair {resume}, gaps {gaps}")
    stimulus = tp.gapped(samples, BUILD_MASK, gaps, seed) if gaps else None
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    await run_and_check(dut, apb, Runner(dut, label), samples, expected, label, stimulus=stimulus, seed=seed)
    await check_assertions(dut)


async def sync_failure_case(dut, gapped):
    """A sync failure while the next packet's plateau is held."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=3)
    samples = failed_then_packet(tables, config, "top/rearm-fail")
    expected = tp.expected_single(samples, tables, config)
    assert expected.sync_failures == 1, f"sync failure: the model's events are {expected.events}"
    failed = next(p for p in expected.packets if not p.decision.ok)
    received = [p for p in expected.packets if p.decision.ok]
    assert len(received) == 1 and expected.beats, "sync failure: the model received no packet after the failure"
    resume = failure_resume(failed, config)
    hold = max(1, config.detect.plateau_hold)
    trigger = received[0].trigger
    dut._log.info(f"sync failure: resume pair {resume}, next trigger at sample {trigger}")
    assert trigger == 2 * resume + hold - 1, "sync failure: the next plateau is not held at the resume pair"
    gaps = gaps_before(resume) if gapped else []
    await rearm_run(dut, tables, config, samples, expected, resume, "sync failure", 701, gaps)


async def short_packet_case(dut, gapped):
    """A one-symbol packet cut short by the start of the next one."""
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=1)
    samples = short_then_packet(tables, config, "top/rearm-short")
    expected = tp.expected_single(samples, tables, config)
    received = [p for p in expected.packets if p.decision.ok]
    assert len(received) == 2 and expected.beats, f"short packet: the model received {len(received)} packets"
    resume = end_resume(received[0], config)
    hold = max(1, config.detect.plateau_hold)
    trigger = received[1].trigger
    dut._log.info(f"short packet: re-arm index {received[0].end}, resume pair {resume}, "
                  f"next trigger at sample {trigger}")
    assert resume == received[0].rearm - 2, (
        f"short packet: resume pair {resume}, the model re-arms with pair {received[0].rearm - 2}")
    assert trigger == 2 * resume + hold - 1, "short packet: the next plateau is not held at the resume pair"
    gaps = gaps_before(resume) if gapped else []
    await rearm_run(dut, tables, config, samples, expected, resume, "short packet", 702, gaps)


def long_then_packet(tables, first, second, seed):
    """A long packet and a short one right behind it."""
    a = tp.even(tp.packet_capture(tables, NUM_ANT, first, seed, packet=1, lead=LEAD))
    b = tp.packet_capture(tables, NUM_ANT, second, seed, packet=2, lead=0, tail=TAIL)
    return tp.even(np.concatenate([a, b], axis=1))


@cocotb.test()
async def rearm_after_long_packet(dut):
    """A 60-symbol packet, longer than half the pair index space, then a short packet right behind it: both as the
    model, so the resume pair must not be taken from indices that wrapped."""
    tables = model_tables()
    first = tp.settings(NUM_ANT, num_data=LONG_SYMBOLS)
    second = tp.settings(NUM_ANT, num_data=NEXT_SYMBOLS)
    samples = long_then_packet(tables, first, second, "top/rearm-long")
    expected = tp.expected_sequence(samples, tables, [first, second])
    received = [p for p in expected.packets if p.decision.ok]
    assert len(received) == 2 and all(p.cut is None for p in received), (
        f"long packet: the model received {len(received)} packets")

    # Check that the two terms of the resume pair lie more than 2^14 pairs apart, so a wrapped comparison errs
    end_term = (received[0].end - 1) // 2 + 2
    decision_term = failure_resume(received[0], first) + LONG_SYMBOLS + 2
    wrapped = (decision_term - end_term) % PIDX_MOD
    dut._log.info(f"long packet: resume terms {end_term} and {decision_term}, the later by wrapped indices "
                  f"{'the second' if 0 < wrapped < PIDX_MOD // 2 else 'the first'}, next trigger at sample "
                  f"{received[1].trigger}")
    assert end_term - decision_term > PIDX_MOD // 2 and 0 < wrapped < PIDX_MOD // 2, (
        "long packet: the resume terms do not reach across the wrap")
    assert received[0].rearm - 2 == end_term, "long packet: the model does not resume at the packet end"
    await run_with_commit_after_trigger(dut, tables, samples, expected, first, second, 703, "long packet",
                                        [0, LONG_SYMBOLS * 192],
                                        [LONG_SYMBOLS * 192 - 1, (LONG_SYMBOLS + NEXT_SYMBOLS) * 192 - 1])
    await check_assertions(dut)


@cocotb.test()
async def rearm_after_sync_failure(dut):
    """A sync failure while the next packet's plateau is held, valid always high: the model's beats."""
    await sync_failure_case(dut, False)


@cocotb.test()
async def rearm_after_sync_failure_gaps(dut):
    """The same sync failure with gaps of 1 to 60 cycles before the re-arm: the model's beats."""
    await sync_failure_case(dut, True)


@cocotb.test()
async def rearm_after_short_packet(dut):
    """A one-symbol packet cut short by the next one, whose trigger the resume pair places: the model's beats."""
    await short_packet_case(dut, False)


@cocotb.test()
async def rearm_after_short_packet_gaps(dut):
    """The same two packets with gaps of 1 to 60 cycles before the packet-end re-arm: the model's beats."""
    await short_packet_case(dut, True)


def ls2_changed_then_packet(tables, config, seed, change):
    """Packet A cut after LS2, with change applied to its samples from the LS1 body on, and packet B behind it."""
    a = tp.even(tp.packet_capture(tables, NUM_ANT, config, seed, packet=1, lead=LEAD))
    ls1 = LEAD + 2 * SHORT_PAIRS
    ls2 = ls1 + config.period
    cut = ls2 + config.period
    a = np.array(a[:, :cut], dtype=complex)
    change(a, ls1, ls2, cut)
    b = tp.packet_capture(tables, NUM_ANT, config, seed, packet=2, lead=LEAD, tail=TAIL)
    return tp.even(np.concatenate([a, b], axis=1))


async def failure_reason_case(dut, seed, change, reason_name, what):
    """A sync failure of one reason, read from the result registers as it happens, then a packet as the model."""
    assert timing is not None, "cannot compute expected values: ck_model.timing not importable"
    reason = getattr(timing, reason_name)
    tables = model_tables()
    config = tp.settings(NUM_ANT, num_data=1)
    samples = ls2_changed_then_packet(tables, config, seed, change)
    expected = tp.expected_single(samples, tables, config)
    dut._log.info(f"{what}: model events {expected.events}")
    assert expected.sync_failures == 1 and len(expected.packets) == 2, f"{what}: the model's events differ"
    failed, after = expected.packets
    assert failed.decision.reason == reason and after.decision.ok, (
        f"{what}: the model gives reasons {failed.decision.reason} and {after.decision.reason}")

    # Stream both, read the failure's results as it happens, and compare everything after the run
    apb = await start(dut)
    await configure(dut, apb, tables, config)
    seen = {}
    addresses = list(decision_registers(failed))
    watcher = cocotb.start_soon(watch_sync_failure(dut, apb, after.trigger // 2, addresses, seen))
    await run_and_check(dut, apb, Runner(dut, what), samples, expected, what)
    await watcher
    assert "cycle" in seen, f"{what}: no sync failure in STATUS before the next packet's trigger"
    wrong = [f"{address:#05x} reads {seen[address]:#x}, model {value:#x}"
             for address, value in decision_registers(failed).items() if seen[address] != value]
    assert not wrong, f"{what}: results of the failed decision differ: " + "; ".join(wrong)
    dut._log.info(f"{what}: sync failure with reason {reason_name} as the model, next packet received bit for bit")
    await check_assertions(dut)


def silent_after_short(a, ls1, ls2, cut):
    a[:, ls1:cut] = 0


def weak_ls2(a, ls1, ls2, cut):
    a[:, ls2:cut] = np.round(a[:, ls2:cut] / WEAK_LS2_DIVISOR)


@cocotb.test()
async def rearm_after_no_path(dut):
    """Zero input from the LS1 prefix on leaves the LS1 search without a path: NO_PATH, then a packet."""
    await failure_reason_case(dut, "top/rearm-no-path", silent_after_short, "REASON_NO_PATH", "no path")


@cocotb.test()
async def rearm_after_weak_ls2(dut):
    """An LS2 an eighth of LS1's amplitude stays below the peak fraction: WEAK, then a packet."""
    await failure_reason_case(dut, "top/rearm-weak", weak_ls2, "REASON_WEAK", "weak LS2")
