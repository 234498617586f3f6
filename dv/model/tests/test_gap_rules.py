"""Acquisition rules counted in samples."""

import numpy as np
import pytest

from ck_model import air, channel, derotate, rx


def settings(num_data):
    config = rx.RxConfig(num_data=num_data)
    config.timing.nc = 48
    config.timing.backoff = 8
    config.timing.search_len = 576 - 48 - 32
    return config


def slipping_packet(ppm, num_data=24, offset_hz=2.0e6, seed="test/rx/slip-corr"):
    tables = air.make_tables()
    config = settings(num_data)
    packet = air.transmit(tables, num_data, lead=700, tail=1500, seed=seed)
    capture = channel.receive(packet, profile="awgn", snr_db=30.0, offset_hz=offset_hz, ppm=ppm, seed=seed)
    return tables, config, capture.samples


def origin_of(samples, tables, config):
    masked, metrics = rx.prepare(samples, tables, config)
    return rx.acquire(masked, tables, config, metrics)[2]


def test_origin_is_a_fixed_pair_count_after_the_accumulation():
    tables = air.make_tables()
    config = settings(2)
    packet = air.transmit(tables, 2, lead=700, tail=1500, seed="test/rx/origin")
    capture = channel.receive(packet, profile="short", snr_db=30.0, offset_hz=1e6, seed="test/rx/origin")
    masked, metrics = rx.prepare(capture.samples, tables, config)
    events, record, first, _ = rx.acquire(masked, tables, config, metrics)
    acc_end = [sample for kind, sample in events if kind == "acq_valid"][-1]
    print(f"accumulation ends at sample {acc_end}, first derotated sample {first}")
    assert first == 2 * ((acc_end >> 1) + 45)

    # Without gaps the origin is the pair presented in the cycle after acq_valid
    acq_cycle = rx.smp_cycle(acc_end) + 44
    assert rx.smp_cycle(first) == acq_cycle + 1


def test_late_opening_compares_pairs():
    # The fall completes in the pair that completes theta_s, then one pair later
    theta_s = 1000
    q = (theta_s >> 1) + 256
    assert not rx.opening_late(2 * q + 1, 1, theta_s)
    assert not rx.opening_late(2 * q, 2, theta_s)
    assert rx.opening_late(2 * q + 2, 1, theta_s)
    assert rx.opening_late(2 * q, 3, theta_s)

    # The pair difference wraps at 15 bits
    assert rx.pair_difference(3, (1 << 15) - 2) == 5
    assert rx.pair_difference((1 << 15) - 2, 3) == -5


@pytest.mark.parametrize("hold", [1, 2, 64, 255])
def test_opening_never_late_within_the_documented_margin(hold):
    falls = np.arange(4000, 4064)
    for offset in range(hold - 512, hold - 500):
        assert not any(rx.opening_late(int(f), hold, int(f) + offset) for f in falls)

    # The exact edge lies one further, where the fall completes in the pair after theta_s's
    assert not any(rx.opening_late(int(f), hold, int(f) + hold - 513) for f in falls)
    assert any(rx.opening_late(int(f), hold, int(f) + hold - 514) for f in falls)


def test_corrections_land_six_windows_after_their_measurement():
    tables, config, samples = slipping_packet(0.0, num_data=20)
    packet = rx.receive(samples, tables, config).packets[0]
    accepted = [c for c in packet.corrections if c.accepted]
    print(f"corrections {[(c.measured, c.landing, c.delta, c.accepted) for c in packet.corrections]}")
    assert packet.corrections[0].measured == 1 and packet.corrections[0].landing == 7
    assert all(c.landing == c.measured + 6 for c in packet.corrections)
    assert all(c.accepted == (c.landing <= config.num_data + 1) for c in packet.corrections)
    assert len(accepted) >= 2
    assert [start for start, _ in packet.changes] == [packet.windows[c.landing].start for c in accepted]
    assert [delta for _, delta in packet.changes] == [c.delta for c in accepted]

    # Each correction settles at least five cycles before its window's first pair is presented
    for correction in accepted:
        assert correction.cycle <= rx.smp_cycle(packet.windows[correction.landing].start) - 5


def test_a_correction_past_the_last_window_is_discarded():
    tables, config, samples = slipping_packet(0.0, num_data=5)
    packet = rx.receive(samples, tables, config).packets[0]
    print(f"corrections {[(c.measured, c.landing, c.accepted) for c in packet.corrections]}")
    assert packet.corrections[0].landing == 7 and not packet.corrections[0].accepted
    assert packet.changes == []
    assert {w.version for w in packet.windows} == {0}


@pytest.mark.parametrize("ppm, late", [(250.0, 0), (-250.0, 1)])
def test_slip_then_correction_lands_on_the_slipped_window(ppm, late):
    tables, config, samples = slipping_packet(ppm)
    packet = rx.receive(samples, tables, config).packets[0]
    period = config.period
    starts = [w.start for w in packet.windows]
    print(f"slips {packet.slips}, changes {[(b - packet.decision.start, d) for b, d in packet.changes]}")
    assert packet.slips and all(is_late == late for _, is_late, _ in packet.slips)

    # A slip measured on window k moves window k + 6 and every later one
    for k, start in enumerate(starts):
        moved = sum(1 if is_late else -1 for _, is_late, target in packet.slips if target <= k)
        assert start == packet.decision.start + k * period + moved
        assert packet.windows[k].slip == any(target == k for _, _, target in packet.slips)
    for cycle, _, target in packet.slips:
        assert packet.windows[target].issue > cycle
        assert cycle <= rx.smp_cycle(starts[target]) - 5

    # A correction landing after a slip steps the increment at the slipped window's first sample
    first_slip = min(target for _, _, target in packet.slips)
    after = [c for c in packet.corrections if c.accepted and c.landing > first_slip]
    assert after
    origin = origin_of(samples, tables, config)
    track = derotate.phase_track(origin, starts[-1] + 512 - origin, packet.incr, packet.changes)
    for correction in after:
        offset = starts[correction.landing] - origin
        assert track.version[offset] == track.version[offset - 1] + 1
        step = (int(track.increment[offset - 1]) - int(track.increment[offset])) % (1 << 32)
        assert step == correction.delta % (1 << 32)

    # Every window's tag carries the version of its first sample
    for k, window in enumerate(packet.windows):
        assert window.version == track.version[window.start - origin]
    assert packet.end == packet.decision.start + config.timing.backoff + 512 + 25 * period + rx.packet_slip_total(packet)


def test_window_phase_matches_the_accumulated_phase():
    tables, config, samples = slipping_packet(-250.0)
    first = origin_of(samples, tables, config)
    packet = rx.receive(samples, tables, config).packets[0]
    last = packet.windows[-1].start + 512
    track = derotate.phase_track(first, last - first, packet.incr, packet.changes)
    for window in packet.windows:
        phase, version = rx._window_phase(first, packet.incr, packet.changes, window.start)
        span = slice(window.start - first, window.start - first + 512)
        assert np.array_equal(phase, track.phase[span])
        assert np.array_equal(version, track.version[span])


def test_stretched_latencies_change_cycles_only(monkeypatch):
    tables, config, samples = slipping_packet(250.0)
    plain = rx.receive(samples, tables, config).packets[0]

    # Delay everything after the input against the input, as input gaps would
    monkeypatch.setattr(rx, "DEROTATE_LATENCY", rx.DEROTATE_LATENCY + 40)
    monkeypatch.setattr(rx, "CHEST_CORRECTION_LATENCY", rx.CHEST_CORRECTION_LATENCY + 20)
    stretched = rx.receive(samples, tables, settings(24)).packets[0]
    print(f"issue of LS1 {plain.windows[0].issue} and {stretched.windows[0].issue}")
    assert stretched.windows[0].issue > plain.windows[0].issue
    assert stretched.decision == plain.decision
    assert [(w.start, w.version, w.slip) for w in stretched.windows] == [
        (w.start, w.version, w.slip) for w in plain.windows]
    assert stretched.changes == plain.changes
    assert [(late, target) for _, late, target in stretched.slips] == [
        (late, target) for _, late, target in plain.slips]
    assert [(t.phase, t.slope, t.applied) for t in stretched.tracks] == [
        (t.phase, t.slope, t.applied) for t in plain.tracks]
    assert [b["lanes"] for b in stretched.beats] == [b["lanes"] for b in plain.beats]
    assert stretched.beats[0]["cycle"] == plain.beats[0]["cycle"] + 40
