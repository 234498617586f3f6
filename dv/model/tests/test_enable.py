"""Receiver enable and drain."""

import numpy as np
import pytest

from ck_model import air, channel, enable, measure, rx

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
