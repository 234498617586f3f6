"""Derotator model."""

import numpy as np

from ck_model import derotate


def test_phase_is_continuous_across_corrections():
    track = derotate.phase_track(100, 3000, incr=123456789, changes=[(1000, -5000000), (2200, 77)])
    increment = np.diff(np.concatenate([[0], track.phase])) % (1 << 32)
    assert np.array_equal(increment, track.increment)
    assert track.phase[0] == 123456789
    assert track.increment[899] == 123456789 and track.increment[900] == (123456789 + 5000000) % (1 << 32)
    assert list(np.unique(track.version)) == [0, 1, 2]
    assert track.version[899] == 0 and track.version[900] == 1 and track.version[2100] == 2
    assert track.increment[2100] == (123456789 + 5000000 - 77) % (1 << 32)


def test_correction_removes_the_measured_residual():
    # Load the coarse step for 1.0 MHz while the tone sits at 1.2 MHz
    n = np.arange(4000)
    turns = 1.2e6 / 1.15e9
    tone = np.round(1000 * np.exp(2j * np.pi * turns * n))
    coarse = -round(1.0e6 / 1.15e9 * 2 ** 32)
    residual = round((turns * 2 ** 32) + coarse)
    print(f"coarse step {coarse}, measured residual {residual} per sample")

    # Send the residual with the sign it was measured with
    out, track = derotate.derotate(tone[None, :], 0, coarse, changes=[(2000, residual)])
    before = np.angle(out[0, 1010] * np.conj(out[0, 1000])) / (2 * np.pi)
    after = np.angle(out[0, 3010] * np.conj(out[0, 3000])) / (2 * np.pi)
    print(f"rotation over 10 samples: {before:.2e} turns before, {after:.2e} after")
    assert abs(before - 10 * residual / 2 ** 32) < 2e-4
    assert abs(after) < 2e-4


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
