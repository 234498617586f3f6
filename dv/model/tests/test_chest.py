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


def window_bins(k):
    """Bins and tap indices of the window of bin k: symmetric out to h, then one-sided away from the nearer cut."""
    lo, hi = (-200, -1) if k < 0 else (1, 200)
    h = min(8, k - lo, hi - k)
    step = 1 if k - lo < hi - k else -1
    bins = [(k, 0)] + [(k - j, j) for j in range(1, h + 1)] + [(k + j, j) for j in range(1, h + 1)]
    bins += [(k + step * j, j) for j in range(h + 1, 9)]
    assert all(lo <= b <= hi for b, _ in bins)
    return h, bins


def float_smooth(average, alpha, taps):
    """Floating-point version of the smoother: derotate, filter each half band, rotate back."""
    k = chest.used_bins()
    position = {int(b): i for i, b in enumerate(k)}
    rotation = np.exp(-2j * np.pi * alpha * k / 65536)
    x = average * rotation
    out = np.zeros_like(x)
    for index, b in enumerate(k):
        h, bins = window_bins(int(b))
        out[index] = sum(taps[h, j] * x[position[other]] for other, j in bins) / chest.TAP_ONE
    return out / rotation


def spread_response(antennas, delays, powers, amplitude=6000.0):
    """Sum of paths at the given delays and relative powers, unit total power times amplitude."""
    gains = np.sqrt(np.asarray(powers, float) / np.sum(powers))
    return sum(g * delay_response(antennas, d, amplitude) for g, d in zip(gains, delays))


def test_smoothing_against_float():
    tables = air.make_tables()
    for taps in (chest.flat_taps(4), chest.reset_taps(), random_sets(5)):
        check_smoothing(tables, taps)


def random_sets(seed):
    """Three sets of random windows that each sum to 1024, every tap in use."""
    rng = np.random.default_rng(seed)
    taps = rng.integers(-200, 200, size=(chest.SMOOTH_SETS, 9, 9))
    for s in range(chest.SMOOTH_SETS):
        for h in range(9):
            taps[s, h, 0] = 0
            taps[s, h, 0] = chest.TAP_ONE - 2 * taps[s, h, 1:h + 1].sum() - taps[s, h, h + 1:].sum()
    return taps


def check_smoothing(tables, taps):
    cases = ((0, [0], [1]), (9, [9], [1]), (30, [30], [1]), (4, [0, 8], [1, 0.5]), (20, [0, 30], [0.5, 1]))
    for name, delays, powers in cases:
        response = spread_response(1, delays, powers, 4000.0)
        ls1, ls2 = long_symbols(tables, response, noise=300.0)
        raw = chest.estimate(ls1.real, ls1.imag, ls2.real, ls2.imag, tables.long_qpsk,
                             ChestSettings(smooth_en=0), 1)
        n = air.natural_index(chest.used_bins())
        average = raw.h_re[0, n] + 1j * raw.h_im[0, n]

        # Force each set in turn through the thresholds
        for thresholds, want in (((0, 0), 0), ((65535, 0), 1), ((65535, 65535), 2)):
            settings = ChestSettings(smooth_en=1, smooth_taps=taps, smooth_thr=thresholds)
            smooth = chest.estimate(ls1.real, ls1.imag, ls2.real, ls2.imag, tables.long_qpsk, settings, 1)
            assert smooth.smooth_set == want
            expected = float_smooth(average, smooth.alpha, np.asarray(taps)[want])
            measured = smooth.h_re[0, n] + 1j * smooth.h_im[0, n]
            error = np.abs(measured - expected)
            print(f"paths {delays}: set {want}, worst error against float smoothing {error.max():.2f} LSB")
            assert error.max() <= 3


def test_reset_windows_reduce_the_error():
    tables = air.make_tables()
    cases = (([0], [1], 100.0), ([9], [1], 100.0), ([0, 6], [1, 0.3], 100.0), ([0, 12, 20], [1, 0.5, 0.25], 100.0),
             ([0], [1], 300.0), ([0, 30], [1, 0.5], 300.0))
    for delays, powers, noise in cases:
        response = spread_response(1, delays, powers, 4000.0)
        ls1, ls2 = long_symbols(tables, response, noise=noise)
        raw = chest.estimate(ls1.real, ls1.imag, ls2.real, ls2.imag, tables.long_qpsk, ChestSettings(smooth_en=0), 1)
        smooth = chest.estimate(ls1.real, ls1.imag, ls2.real, ls2.imag, tables.long_qpsk, ChestSettings(), 1)
        n = air.natural_index(chest.used_bins())
        truth = response[0, n] / np.sqrt(2)
        before = np.mean(np.abs(raw.h_re[0, n] + 1j * raw.h_im[0, n] - truth) ** 2)
        after = np.mean(np.abs(smooth.h_re[0, n] + 1j * smooth.h_im[0, n] - truth) ** 2)
        print(f"paths {delays}: set {smooth.smooth_set}, error {after / before:.3f} of the average's")
        assert after < 0.4 * before


# Noise gains of the default windows as the specification lists them, set by set
STATED_NOISE_GAINS = (
    (0.650, 0.302, 0.185, 0.165, 0.188, 0.191, 0.174, 0.153, 0.135),
    (0.801, 0.308, 0.314, 0.311, 0.256, 0.215, 0.201, 0.208, 0.202),
    (0.785, 0.317, 0.332, 0.321, 0.270, 0.244, 0.250, 0.245, 0.224),
)


def test_windows_sum_to_one():
    for taps in (chest.flat_taps(), chest.flat_taps(3), chest.reset_taps(), random_sets(2)):
        assert taps.shape == (chest.SMOOTH_SETS, 9, 9)
        for s in range(chest.SMOOTH_SETS):
            for h in range(chest.SMOOTH_HALF + 1):
                row = taps[s, h]
                assert row[0] + 2 * np.sum(row[1:h + 1]) + np.sum(row[h + 1:]) == chest.TAP_ONE
    bins = [-200, -199, -193, -192, -9, -8, -5, -2, -1, 1, 2, 8, 9, 192, 193, 196, 200]
    assert list(chest.half_width(bins)) == [0, 1, 7, 8, 8, 7, 4, 1, 0, 0, 1, 7, 8, 8, 7, 4, 0]
    assert list(chest.direction([-200, -193, -8, -1, 1, 8, 193, 200])) == [1, 1, -1, -1, 1, 1, -1, -1]
    for b in bins:
        assert window_bins(b)[0] == chest.half_width([b])[0]


def test_reset_noise_gains_as_stated():
    taps = chest.reset_taps() / chest.TAP_ONE
    for s in range(chest.SMOOTH_SETS):
        for h in range(9):
            row = taps[s, h]
            gain = row[0] ** 2 + 2 * np.sum(row[1:h + 1] ** 2) + np.sum(row[h + 1:] ** 2)
            assert abs(gain - STATED_NOISE_GAINS[s][h]) < 0.0006, f"set {s} h {h}: noise gain {gain:.4f}"


def spread_sums(r):
    """C1 and C2 of one antenna's raw estimate r (complex, indexed by signed bin), written out bin by bin."""
    c1 = c2 = 0
    for lo, hi in ((-200, -1), (1, 200)):
        for k in range(lo, hi):
            c1 += complex(r[k + 1] * np.conj(r[k]))
        for k in range(lo, hi - 1):
            c2 += complex(r[k + 2] * np.conj(r[k]))
    return c1, c2


def test_spread_sums_bin_by_bin():
    tables = air.make_tables()
    for seed, mask in ((3, 0b1), (4, 0b11), (5, 0b10)):
        response = spread_response(2, [0, 5, 17], [1, 0.6, 0.3], 9000.0)
        ls1, ls2 = long_symbols(tables, response, noise=2000.0, seed=seed)
        result = chest.estimate(ls1.real, ls1.imag, ls2.real, ls2.imag, tables.long_qpsk, ChestSettings(), mask)
        c1 = c2 = 0
        for a in range(2):
            if not (mask >> a) & 1:
                continue
            r = {int(b): int(result.raw_re[a, b % 512]) + 1j * int(result.raw_im[a, b % 512])
                 for b in chest.used_bins()}
            one, two = spread_sums(r)
            c1 += one
            c2 += two
        want = (int(c1.real), int(c1.imag), int(c2.real), int(c2.imag))
        assert tuple(result.spread_sum) == want


def test_spread_sums_fit_their_width():
    # Every raw word at -32768 on both parts on four antennas gives the largest sums
    r_re = np.full(512, -32768)
    c1_re = 4 * 398 * 2 * 32768 ** 2
    assert c1_re < 1 << 47
    assert chest.normalize_shift(c1_re, 0) == 47 - c1_re.bit_length()
    assert chest.normalize_shift(0, 0) == 47 and chest.normalize_shift(-1, -1) == 47
    assert chest.normalize_shift(1 << 46, 0) == 0 and chest.normalize_shift(-(1 << 46), 0) == 1
    assert chest.normalize_shift(-(1 << 47), 5) == 0
    assert r_re.min() == -32768


def float_set(c1, c2, thresholds):
    rho = abs(c2) / abs(c1)
    return sum(rho < t / 65536 for t in thresholds)


def test_set_choice_against_float_coherence():
    rng = np.random.default_rng(9)
    checked = 0
    for _ in range(4000):
        size = 2.0 ** rng.uniform(10, 46)
        c1 = size * np.exp(2j * np.pi * rng.random())
        c2 = c1 * rng.uniform(0.95, 1.0) * np.exp(2j * np.pi * rng.random())
        c1 = complex(round(c1.real), round(c1.imag))
        c2 = complex(round(c2.real), round(c2.imag))
        thresholds = (int(rng.integers(62000, 65536)), int(rng.integers(60000, 65536)))
        rho = abs(c2) / abs(c1)

        # Skip cases within the comparison's resolution of a threshold
        if min(abs(rho - t / 65536) for t in thresholds) < 2 ** -14:
            continue
        got = chest.choose_set(int(c1.real), int(c1.imag), int(c2.real), int(c2.imag), thresholds)
        assert got == float_set(c1, c2, thresholds), f"C1 {c1}, C2 {c2}, thresholds {thresholds}"
        checked += 1
    assert checked > 2000


def test_set_choice_on_the_thresholds():
    # C1 = 2^46 needs no shift and gives M1 = 2^30; t = 256 q makes Li = (128 q)^2, so the tie is N2 = t / 2
    c1 = 1 << 46
    t1, t2 = 256 * 254, 256 * 252
    unit = 1 << 31

    def choice(c2_re, c2_im=0, thresholds=(t1, t2)):
        return chest.choose_set(c1, 0, c2_re, c2_im, thresholds)

    cases = [(t1 // 2, 0, 0), (t1 // 2 - 1, 0, 1), (0, -t1 // 2, 0), (0, -(t1 // 2 - 1), 1),
             (t2 // 2, 0, 1), (t2 // 2 - 1, 0, 2), (t1 // 2 + 1, 0, 0)]
    for n2_re, n2_im, want in cases:
        got = choice(n2_re * unit, n2_im * unit)
        assert got == want, f"N2 ({n2_re}, {n2_im}): set {got}, expected {want}"

    # Truncation of C2 below 2^31 keeps a value just over the tie on the tie, and one just under below it
    assert choice(t1 // 2 * unit + unit - 1) == 0
    assert choice(t1 // 2 * unit - 1) == 1

    # A lag-2 sum on the axis with the lag-1 sum on the diagonal keeps its coherence
    assert chest.choose_set(65000, 65000, 91392, 0, chest.RESET_THRESHOLDS) == 0

    # Zero C1, zero thresholds and swapped thresholds
    assert chest.choose_set(0, 0, 5000, 0, chest.RESET_THRESHOLDS) == 0
    assert chest.choose_set(0, 0, 0, 0, chest.RESET_THRESHOLDS) == 0
    assert choice(unit, 0, (0, 0)) == 0
    assert choice(t2 // 2 * unit, 0, (t2, t1)) == 1
    assert choice((t2 // 2 - 1) * unit, 0, (t2, t1)) == 2

    # C2 larger than C1 saturates and counts under no threshold
    assert choice(1 << 60, 1 << 60, (65535, 65535)) == 0
    assert chest.choose_set(1, 0, 1 << 40, 0, (65535, 65535)) == 0


def test_one_path_coherence_and_reset_thresholds():
    tables = air.make_tables()
    response = delay_response(1, 7, 8000.0)
    ls1, ls2 = long_symbols(tables, response)
    result = chest.estimate(ls1.real, ls1.imag, ls2.real, ls2.imag, tables.long_qpsk, ChestSettings(), 1)
    c1_re, c1_im, c2_re, c2_im = result.spread_sum
    rho = abs(complex(c2_re, c2_im)) / abs(complex(c1_re, c1_im))
    print(f"one path: coherence {rho * 65536:.2f} in 1/65536, 198/199 is {65536 * 198 / 199:.2f}")
    assert abs(rho - 198 / 199) < 2e-4
    one_path = 65536 * 198 / 199
    assert chest.RESET_THRESHOLDS == (64946, 64555)
    assert abs(64946 / one_path - 0.996) < 1e-4 and abs(64555 / one_path - 0.99) < 1e-4


def test_set_does_not_follow_noise():
    tables = air.make_tables()
    for noise in (0.0, 300.0, 700.0):
        sets = []
        for seed in range(6):
            ls1, ls2 = long_symbols(tables, delay_response(1, 3, 8000.0), noise=noise, seed=seed)
            result = chest.estimate(ls1.real, ls1.imag, ls2.real, ls2.imag, tables.long_qpsk, ChestSettings(), 1)
            sets.append(result.smooth_set)
        print(f"one path, noise {noise}: sets {sets}")
        assert sets == [0] * 6


def true_coherence(response):
    """|C2| / |C1| of a noise-free channel response in floating point, over the used bins of each half band."""
    value = {int(k): response[0, int(k) % 512] for k in chest.used_bins()}
    c1, c2 = spread_sums(value)
    return abs(c2) / abs(c1)


def test_set_follows_the_spread():
    tables = air.make_tables()
    cases = (([0], [1]), ([0, 2], [1, 0.1]), ([0, 5], [1, 0.3]), ([0, 6], [1, 0.5]), ([0, 10], [1, 0.5]),
             ([3, 9, 14], [1, 0.5, 0.3]), ([0, 20, 40], [1, 1, 1]), ([0, 40], [0.1, 1]))
    seen = set()
    for delays, powers in cases:
        response = spread_response(1, delays, powers, 8000.0)
        rho = true_coherence(response)
        if min(abs(rho - t / 65536) for t in chest.RESET_THRESHOLDS) < 2 ** -12:
            continue
        want = sum(rho < t / 65536 for t in chest.RESET_THRESHOLDS)
        ls1, ls2 = long_symbols(tables, response)
        for smooth_en in (0, 1):
            result = chest.estimate(ls1.real, ls1.imag, ls2.real, ls2.imag, tables.long_qpsk,
                                    ChestSettings(smooth_en=smooth_en), 1)
            print(f"paths {delays}: coherence {rho:.5f}, set {result.smooth_set}, expected {want}")
            assert result.smooth_set == want
            seen.add(want)
    assert seen == {0, 1, 2}


def test_chosen_set_taps_and_thresholds_are_used():
    tables = air.make_tables()
    response = spread_response(1, [0, 10], [1, 0.5], 8000.0)
    ls1, ls2 = long_symbols(tables, response, noise=200.0)
    sets = random_sets(7)
    n = air.natural_index(chest.used_bins())
    outputs = []
    for thresholds, want in (((0, 0), 0), ((65535, 0), 1), ((65535, 65535), 2)):
        settings = ChestSettings(smooth_taps=sets, smooth_thr=thresholds)
        result = chest.estimate(ls1.real, ls1.imag, ls2.real, ls2.imag, tables.long_qpsk, settings, 1)
        assert result.smooth_set == want
        alone = ChestSettings(smooth_taps=np.tile(sets[want], (chest.SMOOTH_SETS, 1, 1)), smooth_thr=thresholds)
        same = chest.estimate(ls1.real, ls1.imag, ls2.real, ls2.imag, tables.long_qpsk, alone, 1)
        assert np.array_equal(result.h_re, same.h_re) and np.array_equal(result.h_im, same.h_im)
        outputs.append(result.h_re[0, n])
    assert not np.array_equal(outputs[0], outputs[1]) and not np.array_equal(outputs[1], outputs[2])


def test_masked_antenna_is_left_out():
    tables = air.make_tables()
    response = delay_response(2, 4)
    ls1, ls2 = long_symbols(tables, response, rotation=0.03)
    both = chest.estimate(ls1.real, ls1.imag, ls2.real, ls2.imag, tables.long_qpsk, ChestSettings(), 0b11)
    one = chest.estimate(ls1.real, ls1.imag, ls2.real, ls2.imag, tables.long_qpsk, ChestSettings(), 0b01)
    assert not one.h_re[1].any() and not one.h_im[1].any()
    assert np.array_equal(one.h_re[0], both.h_re[0])
    assert abs(one.theta - both.theta) <= 1
