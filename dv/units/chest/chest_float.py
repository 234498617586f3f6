"""Floating-point channel estimate with slope removal around the smoother."""

import numpy as np

FFT_N = 512
USED_HALF = 200
SMOOTH_HALF = 4


def signed_bins():
    return np.concatenate([np.arange(-USED_HALF, 0), np.arange(1, USED_HALF + 1)])


def used_bins():
    return np.mod(signed_bins(), FFT_N)


def half_width(k):
    if k < 0:
        room = min(k + USED_HALF, -1 - k)
    else:
        room = min(k - 1, USED_HALF - k)
    return min(SMOOTH_HALF, room)


def to_complex(per_antenna):
    """Turn per-antenna dictionaries keyed by signed bin into arrays over the FFT bins."""
    out = np.zeros((len(per_antenna), FFT_N), complex)
    for a, values in enumerate(per_antenna):
        for k, (re, im) in values.items():
            out[a, k % FFT_N] = re + 1j * im
    return out


class FloatChest:
    """Least squares on both long symbols, averaged, then smoothed between slope removal and restore."""

    def __init__(self, long_qpsk, taps):
        codes = np.asarray(long_qpsk)
        self.conj_sign = (1 - 2 * (codes & 1)) - 1j * (1 - 2 * ((codes >> 1) & 1))
        self.taps = np.asarray(taps, float)

    def run(self, y1, y2):
        y1 = np.asarray(y1, complex)
        y2 = np.asarray(y2, complex)
        self.raw = y1 * self.conj_sign / 2
        self.average = (2 * self.raw - y2 * self.conj_sign) / 4
        total = 0
        for k in signed_bins():
            if k + 1 in (0, USED_HALF + 1):
                continue
            total += np.sum(self.raw[:, (k + 1) % FFT_N] * np.conj(self.raw[:, k % FFT_N]))
        self.alpha = np.angle(total) / (2 * np.pi)
        return self.smooth(self.average, remove_slope=True)

    def smooth(self, values, remove_slope):
        alpha = self.alpha if remove_slope else 0.0
        k_all = np.arange(-FFT_N // 2, FFT_N // 2)
        rotation = np.exp(-2j * np.pi * alpha * k_all)
        flat = {k: values[:, k % FFT_N] * rotation[k + FFT_N // 2] for k in signed_bins()}
        out = np.zeros_like(values)
        for k in signed_bins():
            h = half_width(k)
            total = self.taps[h, 0] * flat[k]
            for j in range(1, h + 1):
                total = total + self.taps[h, j] * (flat[k - j] + flat[k + j])
            out[:, k % FFT_N] = total / rotation[k + FFT_N // 2]
        return out
