"""FFT model against NumPy."""

import numpy as np
import pytest

from ck_model import air, channel, fft


def ofdm_windows(count, snr_db=30.0, seed="test/fft"):
    tables = air.make_tables()
    packet = air.transmit(tables, count, modulation="64qam", seed=seed)
    capture = channel.receive(packet, profile="short", snr_db=snr_db, seed=seed)
    return np.array([capture.samples[0, packet.data_body(i):packet.data_body(i) + air.FFT_N]
                     for i in range(count)])


@pytest.mark.parametrize("schedule", [0x155, 0x01F, 0x1FF, 0x0F5, 0x0AB])
def test_bins_within_the_schedule_bound(schedule):
    windows = ofdm_windows(32)
    result = fft.fft(windows.real, windows.imag, schedule)
    exact = np.fft.fft(windows, axis=1) * 2.0 ** (4 - fft.block_exponent(schedule))
    error = np.max(np.abs(result.bins - exact))
    bound = fft.error_bound(schedule)
    print(f"schedule {schedule:#05x}: worst error {error:.2f} LSB, bound {bound:.2f} LSB")
    assert not result.overflow.any()
    assert error <= bound
    assert result.exponent == bin(schedule).count("1")


def test_bound_values_of_the_document():
    assert round(fft.error_bound(0x155), 1) == 16.2
    assert round(fft.error_bound(0x1FF), 1) == 4.8
    assert round(fft.error_bound(0x01F), 1) == 43.3


def test_extreme_inputs_with_all_shifts():
    rng = np.random.default_rng(7)
    cases = [
        np.full(512, 2047 + 2047j),
        np.full(512, -2048 - 2048j),
        np.where(np.arange(512) % 2, 2047, -2048) + 0j,
        np.exp(2j * np.pi * 37 * np.arange(512) / 512) * 2047,
        rng.integers(-1400, 1400, 512) + 1j * rng.integers(-1400, 1400, 512),
    ]
    windows = np.array([np.round(case.real) + 1j * np.round(case.imag) for case in cases])
    result = fft.fft(windows.real, windows.imag, 0x1FF)
    exact = np.fft.fft(windows, axis=1) * 2.0 ** (4 - 9)
    for index in range(len(cases)):
        if not result.overflow[index]:
            assert np.max(np.abs(result.bins[index] - exact[index])) <= fft.error_bound(0x1FF)


def test_saturation_sets_the_flag():
    windows = ofdm_windows(4)
    result = fft.fft(windows.real, windows.imag, 0x000)
    assert result.overflow.all()
    assert np.max(np.abs(result.re)) == 32767 or np.min(result.re) == -32768
    clean = fft.fft(windows.real, windows.imag, 0x155)
    assert not clean.overflow.any()


def test_twiddle_table_exact_at_quarter_turns():
    re, im = fft.twiddle_table()
    assert (re[0], im[0]) == (65536, 0)
    assert (re[128], im[128]) == (0, -65536)
    assert (re[256], im[256]) == (-65536, 0)
    assert (re[384], im[384]) == (0, 65536)
    assert np.max(np.abs(re + 1j * im - 65536 * np.exp(-2j * np.pi * np.arange(512) / 512))) <= 0.71


def test_output_order_is_bit_reversed():
    windows = ofdm_windows(1)
    result = fft.fft(windows.real, windows.imag)
    k, low, high = fft.output_stream(result)
    assert list(k[:6]) == [0, 128, 64, 192, 32, 160]
    assert np.array_equal(low, result.bins[0, k])
    assert np.array_equal(high, result.bins[0, k + 256])
