"""Derotator model."""

import numpy as np

from ck_model import derotate


def test_phase_is_continuous_across_corrections():
    track = derotate.phase_track(100, 3000, incr=123456789, changes=[(1000, -5000000), (2200, 77)])
    increment = np.diff(np.concatenate([[0], track.phase])) % (1 << 32)
    assert np.array_equal(increment, track.increment)
    assert track.phase[0] == 123456789
    assert track.increment[899] == 123456789 and track.increment[900] == (123456789 - 5000000) % (1 << 32)
    assert list(np.unique(track.version)) == [0, 1, 2]
    assert track.version[899] == 0 and track.version[900] == 1 and track.version[2100] == 2


def test_rotation_against_float():
    rng = np.random.default_rng(37)
    samples = np.round(rng.uniform(-2047, 2047, 5000)) + 1j * np.round(rng.uniform(-2047, 2047, 5000))
    samples *= 0.7
    samples = np.round(samples.real) + 1j * np.round(samples.imag)
    incr = int(-0.003 * 2 ** 32) % (1 << 32)
    out, track = derotate.derotate(samples[None, :], 0, incr)
    expected = samples * np.exp(2j * np.pi * track.phase / 2 ** 32)
    error = np.abs(out[0] - expected)
    print(f"worst error {error.max():.2f} LSB")
    assert error.max() <= 1.5


def test_saturation_and_identity():
    samples = np.array([[2047 + 2047j, -2048 - 2048j, 5 - 7j]])
    out, _ = derotate.derotate(samples, 0, int(2 ** 29))
    assert np.all(np.abs(out.real) <= 2048) and np.all(np.abs(out.imag) <= 2048)
    assert out.real.max() <= 2047 and out.imag.max() <= 2047
    still, _ = derotate.derotate(samples, 0, 0)
    assert np.array_equal(still, samples)
