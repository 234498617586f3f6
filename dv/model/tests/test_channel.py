"""Channel generator constraints."""

import numpy as np
import pytest

from ck_model import air, channel
from ck_model.seeds import named_rng


def test_indoor_profiles_meet_their_limits():
    rng = named_rng("test/indoor")
    strongest = []
    for _ in range(2000):
        profile = channel.indoor_profile(rng)
        assert profile.spread < 48
        assert 0 <= profile.strongest_delay <= 40
        assert abs(np.sum(np.abs(profile.taps) ** 2) - 1) < 1e-9
        assert np.all(profile.taps[:profile.first] == 0)
        strongest.append(profile.strongest_delay)
    assert max(strongest) == 40
    assert np.mean(np.array(strongest) > 32) > 0.1


def test_short_and_dense_profiles():
    rng = named_rng("test/short")
    for _ in range(200):
        short = channel.short_profile(rng)
        assert short.spread <= 16 and short.first == 0
        dense = channel.dense_profile(rng)
        assert dense.spread == 47 and np.count_nonzero(dense.taps) == 48


def test_noise_level():
    rng = named_rng("test/noise")
    noise = channel.add_noise(np.zeros(200000, complex), 10.0, 512.0, rng)
    measured = 10 * np.log10(512.0 ** 2 / np.mean(np.abs(noise) ** 2))
    assert abs(measured - 10.0) < 0.05


def test_quantizer_rounds_and_saturates():
    values = np.array([0.5, -0.5, 1.49, -2048.7, 2047.6, 5000 - 5000j])
    out = channel.quantize(values)
    assert np.array_equal(out.real, [1, 0, 1, -2048, 2047, 2047])
    assert np.array_equal(out.imag, [0, 0, 0, 0, 0, -2048])


@pytest.mark.parametrize("delay", [0.1, 0.5])
def test_resampler_matches_ideal_delay(delay):
    n = np.arange(4000)
    for frequency in (0.05, 0.2, 0.39):
        tone = np.exp(2j * np.pi * frequency * n)
        moved = channel.resample(tone, 0.0, delay)
        ideal = np.exp(2j * np.pi * frequency * (np.arange(len(moved)) + delay))
        error = np.mean(np.abs(moved[100:-100] - ideal[100:-100]) ** 2)
        assert 10 * np.log10(error) < -80


def test_resampler_stretches_time():
    n = np.arange(40000)
    tone = np.exp(2j * np.pi * 0.3 * n)
    moved = channel.resample(tone, 40.0)
    ideal = np.exp(2j * np.pi * 0.3 * np.arange(len(moved)) * (1 + 40e-6))
    assert np.max(np.abs(moved[100:-100] - ideal[100:-100])) < 1e-3


def test_carrier_offset_reaches_the_wrap_edge():
    assert abs(channel.COARSE_WRAP_HZ - 8.984375e6) < 1
    tone = channel.apply_carrier_offset(np.ones(128, complex), channel.COARSE_WRAP_HZ)
    assert np.isclose(np.angle(tone[64] * np.conj(tone[0])), np.pi) or \
        np.isclose(np.angle(tone[64] * np.conj(tone[0])), -np.pi)


def test_capture_options():
    tables = air.make_tables()
    packet = air.transmit(tables, 2, lead=64, tail=64)
    capture = channel.receive(packet, num_ant=4, profile="indoor", snr_db=20.0,
                              dead=[2], dead_mode="zero", seed="test/capture")
    assert capture.samples.shape == (4, len(packet.samples))
    assert np.all(capture.samples[2] == 0)
    assert not np.array_equal(capture.samples[0], capture.samples[1])
    hot = channel.receive(packet, gain=8.0, seed="test/capture")
    assert np.mean(np.abs(hot.samples.real) == 2048) > 0.001
    assert np.max(hot.samples.real) == 2047
    again = channel.receive(packet, num_ant=4, profile="indoor", snr_db=20.0,
                            dead=[2], dead_mode="zero", seed="test/capture")
    assert np.array_equal(capture.samples, again.samples)


def test_antennas_share_indoor_delays():
    tables = air.make_tables()
    packet = air.transmit(tables, 1, lead=64, tail=64)
    for index in range(20):
        capture = channel.receive(packet, num_ant=4, profile="indoor", seed="test/shared", index=index)
        assert len({(p.first, p.first + p.spread) for p in capture.profiles}) == 1
        assert len({tuple(np.round(p.taps, 6)) for p in capture.profiles}) == 4
