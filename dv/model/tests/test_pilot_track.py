"""Pilot tracker model."""

import numpy as np

from ck_model import air, pilot_track
from ck_model.pilot_track import Tracker, TrackSettings


def test_normalizer():
    tables = air.make_tables()
    norm = pilot_track.normalizer(tables.pilot_bins)
    assert norm.sk == int(np.sum(tables.pilot_bins))
    assert norm.skk >= 87040 and 16 <= norm.x <= 29
    assert (1 << 16) < norm.inv <= (1 << 17)
    assert abs(norm.inv - 2.0 ** 46 / (norm.skk * 2.0 ** (29 - norm.x))) < 1


def test_line_fit_against_float():
    tables = air.make_tables()
    norm = pilot_track.normalizer(tables.pilot_bins)
    k = pilot_track.signed_bins(tables.pilot_bins)
    rng = np.random.default_rng(29)
    settings = TrackSettings(phase_gain=0, freq_gain=15, slope_gain=0, rate_gain=15, nco_en=0, slip_en=0)
    for _ in range(50):
        phase = rng.integers(-3000, 3000)
        slope = rng.uniform(-20, 20)
        theta = np.round(phase + slope * k + rng.normal(0, 40, len(k))).astype(np.int64)
        tracker = Tracker(settings=settings, norm=norm, pilot_bins=tables.pilot_bins)
        tracker.start(0)
        result = tracker.step(0, theta, nco_ver=0, slip_flag=False)
        e = np.clip(theta, -8192, 8191)
        ske = np.sum(norm.centred * e)
        ideal_ds = 2 ** 12 * ske / norm.skk
        ideal_dp = (np.sum(e) - result.ds * norm.sk / 256) / 16
        assert abs(result.ds - ideal_ds) <= 1
        assert abs(result.dp - ideal_dp) <= 1


def test_angles_of_combined_pilots():
    tables = air.make_tables()
    rng = np.random.default_rng(31)
    h = (rng.standard_normal((2, 16)) + 1j * rng.standard_normal((2, 16))) * 3000
    turn = rng.uniform(-0.4, 0.4, 16)
    y = h * np.sqrt(2) * tables.pilot_values * np.exp(2j * np.pi * turn)
    theta = pilot_track.pilot_angles(np.round(y.real), np.round(y.imag), np.round(h.real),
                                     np.round(h.imag), tables.pilot_qpsk, 0b11)
    error = (theta - turn * 65536 + 32768) % 65536 - 32768
    assert np.max(np.abs(error)) <= 4


def run_drift(settings, frequency, slope_rate, symbols=64):
    """Feed pilot angles of a constant frequency and slope drift, returning the outputs."""
    tables = air.make_tables()
    norm = pilot_track.normalizer(tables.pilot_bins)
    k = pilot_track.signed_bins(tables.pilot_bins)
    tracker = Tracker(settings=settings, norm=norm, pilot_bins=tables.pilot_bins)
    tracker.start(0)
    outputs = []
    for index in range(symbols):
        phase = frequency * (index + 1.5)
        slope = slope_rate * index
        theta = np.round((phase + slope * k) * 65536).astype(np.int64)
        theta = (theta + 32768) % 65536 - 32768
        result = tracker.step(index, theta, nco_ver=1, slip_flag=False)
        outputs.append((result, phase, slope))
    return outputs


def test_filters_follow_a_drift_without_lag():
    settings = TrackSettings(phase_gain=1, freq_gain=4, slope_gain=1, rate_gain=5, nco_en=0, slip_en=0)
    outputs = run_drift(settings, frequency=0.002, slope_rate=2e-6)
    for result, phase, slope in outputs[-8:]:
        phase_error = (result.phase - phase * 65536 + 32768) % 65536 - 32768
        slope_error = result.slope - slope * 2 ** 24
        assert abs(phase_error) <= 4
        assert abs(slope_error) <= 4


def test_corrections_and_slips_are_requested():
    settings = TrackSettings(phase_gain=1, freq_gain=3, slope_gain=1, rate_gain=4, nco_en=1, slip_en=1)
    outputs = run_drift(settings, frequency=0.004, slope_rate=4e-5, symbols=40)
    corrections = [result.correction for result, _, _ in outputs if result.correction is not None]
    slips = [result.slip_late for result, _, _ in outputs if result.slip_late is not None]
    full = 0.004 * 2 ** 32 / 576
    assert len(corrections) == 1
    assert 0 < corrections[0] <= full
    assert slips == [0]


def predicted_angles(tracker, k):
    """Pilot angles that the tracker predicts for its next symbol, from the document's formulas."""
    php = (tracker.ph + tracker.fr) % (1 << 32)
    slp = max(-(1 << 30), min(1 << 30, tracker.sl + tracker.rt))
    phq = ((php + (1 << 15)) >> 16) % (1 << 16)
    slq = max(-32768, min(32767, (slp + (1 << 13)) >> 14))
    return ((phq * 256 + 128 + slq * k) % (1 << 24)) >> 8


def test_slope_and_rate_are_clamped():
    tables = air.make_tables()
    norm = pilot_track.normalizer(tables.pilot_bins)
    k = pilot_track.signed_bins(tables.pilot_bins)
    settings = TrackSettings(phase_gain=1, freq_gain=3, slope_gain=0, rate_gain=0, nco_en=0, slip_en=0)
    tracker = Tracker(settings=settings, norm=norm, pilot_bins=tables.pilot_bins)
    for sign in (1, -1):
        tracker.start(0)
        tracker.sl = sign * ((1 << 30) - 100)
        tracker.rt = sign * ((1 << 28) - 100)

        # Add a slope residual of the same sign on top of the prediction
        for index in range(3):
            theta = predicted_angles(tracker, k) + sign * 20 * (k - np.mean(k)).astype(np.int64) // 16
            tracker.step(index, theta, nco_ver=0, slip_flag=False)
            print(f"sign {sign}, symbol {index}: slope {tracker.sl}, rate {tracker.rt}")
            assert tracker.sl == sign * (1 << 30) and tracker.rt == sign * (1 << 28)


def test_estimator_delta_is_saturated_at_start():
    tables = air.make_tables()
    norm = pilot_track.normalizer(tables.pilot_bins)
    tracker = Tracker(settings=TrackSettings(), norm=norm, pilot_bins=tables.pilot_bins)
    tracker.start(5_000_000)
    assert tracker.fr == ((1 << 21) - 1) * 576
    assert tracker.nco.fc == tracker.fr and tracker.nco.off == ((1 << 21) - 1) * 511 >> 1


def test_pilots_wait_for_the_estimate_set():
    from ck_model import rx

    # Two pilots before the set is complete, one after
    entries, released = rx.pilot_entry_cycles([100, 101, 300], complete=239)
    assert entries == [240, 241, 302] and released == 301
    entries, _ = rx.pilot_entry_cycles([236, 237, 238, 239, 240], complete=239)
    assert entries == [240, 241, 242, 243, 244]
    entries, _ = rx.pilot_entry_cycles([600, 601], complete=239, released=released)
    assert entries == [602, 603]
