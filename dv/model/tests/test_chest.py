"""Channel estimator model."""

import numpy as np

from ck_model import air, chest
from ck_model.chest import ChestSettings


def long_symbols(tables, response, rotation=0.0, noise=0.0, seed=23):
    """LS1 and LS2 bins of a channel response on the natural grid, one row per antenna."""
    rng = np.random.default_rng(seed)
    value = np.zeros(512, complex)
    n = air.natural_index(air.USED_BINS)
    value[n] = air.qpsk_value(tables.long_qpsk[n])
    shape = response.shape
    ls1 = response * value + noise * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))
    ls2 = -response * value * np.exp(2j * np.pi * rotation) + noise * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))
    return np.round(ls1), np.round(ls2)


def delay_response(antennas, delay, amplitude=6000.0):
    k = np.arange(512)
    k = np.where(k < 256, k, k - 512)
    return np.tile(amplitude * np.exp(-2j * np.pi * k * delay / 512), (antennas, 1))


def test_raw_estimate_and_slope():
    tables = air.make_tables()
    for delay in (0, 5, 17, 40):
        ls1, ls2 = long_symbols(tables, delay_response(2, delay))
        result = chest.estimate(ls1.real, ls1.imag, ls2.real, ls2.imag, tables.long_qpsk,
                                ChestSettings(smooth_en=0), ant_mask=0b11)
        n = air.natural_index(air.USED_BINS)
        expected = delay_response(2, delay)[:, n] / np.sqrt(2)
        raw = result.raw_re[:, n] + 1j * result.raw_im[:, n]
        assert np.max(np.abs(raw - expected)) <= 1.5
        print(f"delay {delay}: alpha {result.alpha}, expected {-128 * delay}")
        assert abs(result.alpha + 128 * delay) <= 2


def test_rotation_and_correction():
    tables = air.make_tables()
    for cp_long, period in ((0, 576), (1, 640)):
        for rotation in (0.0, 0.01, -0.02, 0.1):
            ls1, ls2 = long_symbols(tables, delay_response(1, 3), rotation=rotation)
            settings = ChestSettings(smooth_en=0, cp_long=cp_long)
            result = chest.estimate(ls1.real, ls1.imag, ls2.real, ls2.imag, tables.long_qpsk, settings, 1)
            assert abs(result.theta - rotation * 65536) <= 2
            assert abs(result.delta - rotation * 2 ** 32 / period) <= 2 ** 16 / period * 2 + 1
            average = result.h_re + 1j * result.h_im
            n = air.natural_index(air.USED_BINS)
            mean = delay_response(1, 3)[:, n] * (1 + np.exp(2j * np.pi * rotation)) / 2 / np.sqrt(2)
            assert np.max(np.abs(average[:, n] - mean)) <= 1.5


def float_smooth(average, alpha, taps):
    """Floating-point version of the smoother: derotate, filter each half band, rotate back."""
    k = chest.used_bins()
    rotation = np.exp(-2j * np.pi * alpha * k / 65536)
    x = average * rotation
    widths = chest.half_width(k)
    out = np.zeros_like(x)
    for index, h in enumerate(widths):
        total = taps[h, 0] * x[index]
        for j in range(1, h + 1):
            total += taps[h, j] * (x[index - j] + x[index + j])
        out[index] = total / chest.TAP_ONE
    return out / rotation


def test_smoothing_against_float():
    tables = air.make_tables()
    for taps in (chest.flat_taps(4), chest.reset_taps()):
        check_smoothing(tables, taps)


def check_smoothing(tables, taps):
    for delay in (0, 9, 30):
        ls1, ls2 = long_symbols(tables, delay_response(1, delay, 4000.0), noise=300.0)
        raw = chest.estimate(ls1.real, ls1.imag, ls2.real, ls2.imag, tables.long_qpsk,
                             ChestSettings(smooth_en=0), 1)
        smooth = chest.estimate(ls1.real, ls1.imag, ls2.real, ls2.imag, tables.long_qpsk,
                                ChestSettings(smooth_en=1, smooth_taps=taps), 1)
        n = air.natural_index(chest.used_bins())
        average = raw.h_re[0, n] + 1j * raw.h_im[0, n]
        expected = float_smooth(average, smooth.alpha, taps)
        measured = smooth.h_re[0, n] + 1j * smooth.h_im[0, n]
        error = np.abs(measured - expected)
        print(f"delay {delay}: worst error against float smoothing {error.max():.2f} LSB")
        assert error.max() <= 3
        truth = delay_response(1, delay, 4000.0)[0, n] / np.sqrt(2)
        assert np.mean(np.abs(measured - truth) ** 2) < 0.3 * np.mean(np.abs(average - truth) ** 2)


def test_windows_sum_to_one():
    for taps in (chest.flat_taps(), chest.flat_taps(3), chest.reset_taps()):
        for h in range(chest.SMOOTH_HALF + 1):
            assert taps[h, 0] + 2 * np.sum(taps[h, 1:h + 1]) == chest.TAP_ONE
            assert not taps[h, h + 1:].any()
    bins = [-200, -199, -9, -5, -2, -1, 1, 2, 196, 192, 200]
    assert list(chest.half_width(bins)) == [0, 1, 8, 4, 1, 0, 0, 1, 4, 8, 0]


def test_reset_window_is_flat_over_the_expected_spread():
    taps = chest.reset_taps()[chest.SMOOTH_HALF] / chest.TAP_ONE
    j = np.arange(1, chest.SMOOTH_HALF + 1)
    gain = taps[0] + 2 * np.sum(taps[1:] * np.cos(2 * np.pi * np.outer(np.arange(0, 8.01, 0.25), j) / 512), axis=1)
    worst = 20 * np.log10(np.max(np.abs(1 - gain)))
    noise = taps[0] ** 2 + 2 * np.sum(taps[1:] ** 2)
    print(f"widest window: bias {worst:.1f} dB within 8 samples of the centre, noise gain {noise:.3f}")
    assert worst < -43
    assert noise < 1 / 7


def test_masked_antenna_is_left_out():
    tables = air.make_tables()
    response = delay_response(2, 4)
    ls1, ls2 = long_symbols(tables, response, rotation=0.03)
    both = chest.estimate(ls1.real, ls1.imag, ls2.real, ls2.imag, tables.long_qpsk, ChestSettings(), 0b11)
    one = chest.estimate(ls1.real, ls1.imag, ls2.real, ls2.imag, tables.long_qpsk, ChestSettings(), 0b01)
    assert not one.h_re[1].any() and not one.h_im[1].any()
    assert np.array_equal(one.h_re[0], both.h_re[0])
    assert abs(one.theta - both.theta) <= 1
