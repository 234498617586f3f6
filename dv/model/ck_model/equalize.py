"""Equalizer and combiner model."""

from dataclasses import dataclass

import numpy as np

from . import common
from .fixed import as_int, round_shift, saturate

PASS_PAIRS = 201
FIRST_PAIR = 156
BEATS = 192


def pass_bins():
    """Signed bins of the 201-pair pass, lane 0 then lane 1 of every pair."""
    c = np.arange(PASS_PAIRS)
    return np.stack([2 * c - 200, 2 * c - 199], axis=1).reshape(-1)


def data_bins(pilot_mask):
    """Data bins in ascending signed order."""
    k = pass_bins()
    used = (k != 0) & (np.abs(k) <= 200)
    return k[used & ~np.asarray(pilot_mask)[np.mod(k, 512)]]


def reciprocal_seed_table():
    i = np.arange(64)
    return np.floor(65536 / (129 + 2 * i) + 0.5).astype(np.int64)


def reciprocal(m):
    """Newton-Raphson reciprocal Y2 of a mantissa 2^17 <= M < 2^18."""
    m = as_int(m)
    y = reciprocal_seed_table()[(m >> 11) % 64] << 8
    for _ in range(2):
        t = (m * y) >> 17
        e = (1 << 18) - t
        y = (y * e) >> 17
    return y


def log2_floor(values):
    values = as_int(values)
    out = np.zeros(values.shape, np.int64)
    for bit in range(63):
        out = np.where(values >> bit != 0, bit, out)
    return out


def _scale(values, shift):
    """Multiply by 2^shift, flooring when shift is negative."""
    values = as_int(values)
    shift = as_int(shift)
    return np.where(shift >= 0, values << np.maximum(shift, 0), values >> np.maximum(-shift, 0))


@dataclass
class EqualizeSettings:
    out_scale: int = 45
    weight_scale: int = 16
    ant_mask: int = 0xF


@dataclass
class EqualizedSymbol:
    """Data subcarriers in ascending bin order with their weights."""
    bins: np.ndarray
    i: np.ndarray
    q: np.ndarray
    weight: np.ndarray

    @property
    def values(self):
        return self.i + 1j * self.q


def equalize(y_re, y_im, h_re, h_im, pilot_mask, settings, phase=0, slope=0, exponent=5):
    """Equalize one symbol.

    y and h hold the 16-bit bins and channel words of every antenna on the
    natural grid, one row per antenna. phase and slope are trk_phase and
    trk_slope, exponent the symbol's block exponent.
    """
    k = data_bins(pilot_mask)
    n = np.mod(k, 512)
    rows = range(np.atleast_2d(y_re).shape[0])
    enabled = [a for a in rows if (settings.ant_mask >> a) & 1]

    # Combine the enabled antennas
    num_re = np.zeros(len(k), np.int64)
    num_im = np.zeros(len(k), np.int64)
    power = np.zeros(len(k), np.int64)
    for a in enabled:
        yr, yi = as_int(y_re[a][n]), as_int(y_im[a][n])
        hr, hi = as_int(h_re[a][n]), as_int(h_im[a][n])
        num_re += (yr * hr + yi * hi) >> 3
        num_im += (yi * hr - yr * hi) >> 3
        power += (hr * hr + hi * hi) >> 3

    # Normalize by the power's exponent
    zero = power == 0
    s = log2_floor(np.where(zero, 1, power))
    m = _scale(np.where(zero, 1 << 17, power), 17 - s)
    nq_re = saturate(_scale(num_re, 14 - s), 20)[0]
    nq_im = saturate(_scale(num_im, 14 - s), 20)[0]

    # Scale by the reciprocal and the output gain
    gain = (reciprocal(m) * settings.out_scale) >> 7

    # Turn by the tracker's phase and slope
    a_phase = (phase * 256 + 128 + slope * k) % (1 << 24)
    psi = a_phase >> 8
    cos, sin = common.sincos(psi)
    r_re = round_shift(nq_re * cos + nq_im * sin, 14)
    r_im = round_shift(nq_im * cos - nq_re * sin, 14)
    out_i = saturate(round_shift(r_re * gain, 17), 16)[0]
    out_q = saturate(round_shift(r_im * gain, 17), 16)[0]

    # Weigh by the summed power at the unscaled FFT level
    v = m * settings.weight_scale
    weight = np.minimum(255, _scale(v, s + 2 * exponent - 41))

    out_i = np.where(zero, 0, out_i)
    out_q = np.where(zero, 0, out_q)
    weight = np.where(zero, 0, weight)
    return EqualizedSymbol(bins=k, i=out_i, q=out_q, weight=weight)


def beats(symbol, first_of_packet, last_of_packet):
    """Pack one equalized symbol into 192 beats of two lanes."""
    lanes = np.stack([symbol.i, symbol.q, symbol.weight], axis=1).reshape(BEATS, 2, 3)
    out = []
    for index in range(BEATS):
        out.append({
            "lanes": [tuple(int(v) for v in lanes[index, lane]) for lane in range(2)],
            "last": index == BEATS - 1,
            "pkt_first": first_of_packet and index == 0,
            "pkt_last": last_of_packet and index == BEATS - 1,
            "early_end": False,
        })
    return out
