"""Receiver enable and drain."""

import numpy as np
import pytest

from ck_model import air, channel, enable, measure, rx, timing
from test_rx import phase_by_sample

LEAD = 300


def reset_config(num_data=4):
    args = measure.parser("enable", 1).parse_args([])
    return measure.config_from(args, num_data=num_data)


def short_burst(tables, quiet_pairs):
    """Three short repeats after a silent lead, then silence."""
    sent = air.transmit(tables, 1, lead=LEAD, seed="test/enable/burst")
    burst = np.zeros(LEAD + 192 + 2 * quiet_pairs, complex)
    burst[LEAD:LEAD + 192] = np.asarray(sent.samples)[LEAD:LEAD + 192]
    return channel.quantize(burst)[None, :]


def packet(tables, seed, num_data=4, lead=LEAD, tail=600):
    sent = air.transmit(tables, num_data, lead=lead, tail=tail, seed=seed)
    samples = channel.receive(sent, profile="awgn", snr_db=30.0, offset_hz=1e6, seed=seed).samples
    return samples[:, :samples.shape[1] // 2 * 2]


def low(first, last):
    return {cycle: False for cycle in range(first, last + 1)}


def test_stretches_and_resume():
    runs = enable.stretches({**low(101, 102), **low(3001, 5000)})
    assert [(run.disable, run.enable) for run in runs] == [(100, 102), (3000, 5000)]
    assert (runs[0].resume, runs[0].admit) == (1124, 1125)
    assert (runs[1].resume, runs[1].admit) == (5001, 5001)
    pattern = enable.symbol_enable(runs)
    assert min(pattern) == 101 and 1124 in pattern and 1125 not in pattern and 5000 in pattern


@pytest.mark.parametrize("offset", range(27))
def test_trigger_events_across_the_detector_latency(offset):
    tables = air.make_tables()
    config = reset_config()
    samples = short_burst(tables, 1500)
    clean = rx.receive(samples, tables, config)
    trigger = clean.events[0][1] >> 1
    w = trigger + offset
    result = rx.receive(samples, tables, config, enable=low(w + 1, w + 2))
    leave = rx.smp_cycle(clean.events[0][1]) + enable.DETECT_LATENCY
    print(f"offset {offset}: events {result.events}, strobes {result.strobes}")
    if leave > w + 1:
        assert result.events == [] and result.strobes == []
    elif leave == w + 1:
        assert result.events == [] and result.strobes == [(w + 1, "agc_freeze"), (w + 2, "agc_release")]
    else:
        assert result.events == clean.events[:1]
        assert result.strobes == [(leave, "agc_freeze"), (w + 2, "agc_release")]


def test_fall_of_a_pair_before_the_disable_is_lost():
    tables = air.make_tables()
    config = reset_config()
    first = packet(tables, "test/enable/fall")
    clean = rx.receive(first, tables, config)
    fall = [enable.leave_cycle(kind, sample, config.detect.plateau_hold)
            for kind, sample in clean.events if kind == "fall_valid"][0]
    w = fall - enable.DETECT_LATENCY
    result = rx.receive(first, tables, config, enable=low(w + 1, w + 2))
    kinds = [kind for kind, _ in result.events]
    assert kinds == ["agc_freeze", "acq_valid"] and not result.packets and not result.stream
    freeze = rx.smp_cycle(clean.events[0][1]) + enable.DETECT_LATENCY
    assert result.strobes == [(freeze, "agc_freeze"), (w + 2, "agc_release")]


def test_aborted_packet_leaves_only_committed_beats_and_the_next_is_whole():
    tables = air.make_tables()
    config = reset_config()
    first = packet(tables, "test/enable/window")
    clean = rx.receive(first, tables, config)
    beats = clean.beats
    second_last = beats[2 * 192 - 1]["cycle"]
    following = packet(tables, "test/enable/next", lead=0)

    # Clear ENABLE while the third symbol is in the units, set it again three cycles later
    w = second_last + 100
    silent = np.zeros((1, 2 * (w + 1100) - first.shape[1]), complex)
    samples = np.concatenate([first, silent, following], axis=1)
    result = rx.receive(samples, tables, config, enable=low(w + 1, w + 3))
    delivered = [beat for _, beat in result.stream]
    print(f"disable at {w}: {len(delivered)} beats, packets {[p.trigger for p in result.packets]}")
    assert delivered[:384] == [dict(beat, early_end=n == 383) for n, beat in enumerate(beats[:384])]
    assert len(delivered) == 384 + 4 * 192
    assert delivered[384]["pkt_first"] and delivered[-1]["pkt_last"]
    assert not any(beat["early_end"] for beat in delivered[384:])
    assert all(cycle > w + enable.DRAIN_CYCLES for cycle, _ in result.stream[384:])

    # Search from the resume cycle on, in taken pairs
    resume = w + 1 + enable.DRAIN_CYCLES + 1
    assert result.packets[-1].trigger >= 2 * resume
    # The first packet had ended, so the disable finds the gain free
    assert not [cycle for cycle, _ in result.strobes if w < cycle <= resume]


def test_late_enable_resumes_two_cycles_after_the_write():
    tables = air.make_tables()
    config = reset_config()
    silent = np.zeros((1, 2 * 3000), complex)
    following = packet(tables, "test/enable/late", lead=0)
    samples = np.concatenate([silent, following], axis=1)
    w, w_set = 100, 2950
    assert w_set + 2 < 3000
    result = rx.receive(samples, tables, config, enable=low(w + 1, w_set))
    clean = rx.receive(samples, tables, config)
    assert len(result.stream) == len(clean.stream) == 4 * 192
    assert [beat for _, beat in result.stream] == [beat for _, beat in clean.stream]

    # Nothing is taken while disabled, and the search resumes before the packet, so nothing moves
    assert result.events == clean.events
    assert result.strobes == enable.strobes(clean, [config])


def test_no_disable_changes_nothing():
    tables = air.make_tables()
    config = reset_config()
    samples = packet(tables, "test/enable/none")
    plain = rx.receive(samples, tables, config)
    high = rx.receive(samples, tables, config, enable=[True] * 20000)
    assert [beat for _, beat in plain.stream] == [beat for _, beat in high.stream]
    assert plain.events == high.events


def test_resume_turns_the_samples_ahead_of_the_origin_with_the_rotation_before_the_disable():
    tables = air.make_tables()
    config = reset_config()
    hold = config.detect.plateau_hold
    first = packet(tables, "test/enable/history/first")
    second = packet(tables, "test/enable/history/second", lead=0)

    # Resume the search 240 pairs into the second packet's short section, late enough to move its origin past LS1
    w = 3000
    resume = w + enable.DRAIN_CYCLES
    gap = np.zeros((1, 2 * (resume - 240) - first.shape[1]), complex)
    samples = np.concatenate([first, gap, second], axis=1)
    result = rx.receive(samples, tables, config, enable=low(w + 1, w + 2))
    earlier, later = result.packets
    print(f"first packet: increment {earlier.incr}, re-arm {earlier.rearm}; second: trigger {later.trigger}")
    assert earlier.decision.ok and earlier.rearm < w and earlier.incr != 0
    assert later.trigger >= 2 * resume

    # Place both origins among the pairs taken, which leave out the two with ENABLE low
    skipped = 4
    kept = np.delete(samples, range(2 * (w + 1), 2 * (w + 3)), axis=1)
    acquisitions = [sample for kind, sample in result.events if kind == "acq_valid"]
    assert len(acquisitions) == 2, f"acquisitions {acquisitions}"
    origin = rx.acquisition_origin(acquisitions[1] - skipped)
    origins = [(2 * rx.acquisition_origin(acquisitions[0]), earlier.incr, tuple(earlier.changes)),
               (2 * origin, later.incr, ())]
    fall = later.fall - skipped
    theta_s = fall + config.timing.search_offset
    print(f"second packet: search from sample {theta_s}, origin at sample {2 * origin}, decision {later.decision}")
    assert theta_s < 2 * origin

    # Decide the second packet's timing on samples turned one at a time across the disable
    phase = phase_by_sample(kept.shape[1], origins)
    turned = kept.astype(complex).copy()
    turned[0, origins[0][0]:] = rx.derotate.rotate(kept[0, origins[0][0]:], phase[origins[0][0]:])
    late = rx.opening_late(fall, hold, theta_s)
    want = timing.fine_timing(turned, tables.long_coef, fall, config.timing, late=late, origin=origin)
    assert later.decision == want, f"decision {later.decision}, expected {want}"

    # Check that phase zero ahead of the origin would decide otherwise
    alone, _ = rx.derotate.derotate(kept, 2 * origin, later.incr)
    other = timing.fine_timing(alone, tables.long_coef, fall, config.timing, late=late, origin=origin)
    print(f"with phase zero ahead of the origin: {other}")
    assert other != want, "the decision does not read the samples ahead of the origin"


@pytest.mark.parametrize("cut", [105, 106, 211, 212])
def test_disable_keeps_the_acquisitions_and_landings_up_to_the_cut(cut):
    # The first acq_valid leaves in cycle 50 + 2 + 44 + 10, the first landing pair is presented in 200 + 2 + 10
    history = [(10, 5, ())]
    found = [(190, 7, ((400, 3), (3000, 4))), (2090, 9, ())]
    part = rx.RxResult(events=[("agc_freeze", 50), ("acq_valid", 100), ("acq_valid", 2000)], origins=history + found)
    kept = enable.taken_origins(part, history, 10, cut)
    print(f"cut {cut}: {kept}")
    if cut < 106:
        assert kept == history
    elif cut < 212:
        assert kept == history + [(190, 7, ())]
    else:
        assert kept == history + [(190, 7, ((400, 3),))]
    assert enable.taken_origins(part, history, 10, None) == history + found


@pytest.mark.parametrize("offset", [0, 23, 24, 200, 400, 600])
def test_counted_events_agree_with_the_sequencer(offset):
    tables = air.make_tables()
    config = reset_config()
    samples = np.concatenate([packet(tables, "test/enable/count"), packet(tables, "test/enable/count/next")], axis=1)
    clean = rx.receive(samples, tables, config)
    w = (clean.events[0][1] >> 1) + offset
    result = rx.receive(samples, tables, config, enable=low(w + 1, w + 2))
    gain = result.gain
    print(f"offset {offset}: events {result.events}, strobes {result.strobes}, error {gain.error}")
    assert gain.error is None
    assert gain.detections == sum(1 for kind, _ in result.events if kind == "agc_freeze")
    assert gain.false_triggers == sum(1 for kind, _ in result.events if kind == "false_trig")
    assert gain.sync_failures == sum(1 for kind, _ in result.events if kind == "sync_fail")
    assert result.strobes == gain.strobes() and result.strobes
    kinds = [name for _, name in result.strobes]
    assert kinds == ["agc_freeze", "agc_release"] * (len(kinds) // 2)
