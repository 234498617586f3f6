"""Channel estimator model."""

from dataclasses import dataclass, field

import numpy as np

from . import common
from .fixed import as_int, round_shift, saturate, wrap

USED_HALF = 200
SMOOTH_HALF = 8
TAP_W = 12
TAP_FRAC = 10
TAP_ONE = 1 << TAP_FRAC
K_CONSTANT = {0: 29127, 1: 26214}

# Low-pass windows, flat within -43 dB over plus or minus 8 samples about the centre
RESET_TAPS = (
    (1024,),
    (344, 340),
    (232, 218, 178),
    (218, 201, 146, 56),
    (214, 200, 154, 78, -27),
    (194, 186, 155, 103, 31, -60),
    (174, 167, 146, 112, 64, 4, -68),
    (156, 149, 135, 112, 79, 38, -11, -68),
    (136, 134, 124, 107, 85, 56, 21, -19, -64),
)


def reset_taps():
    """Register reset windows, one row per half-width, taps past the half-width zero."""
    taps = np.zeros((SMOOTH_HALF + 1, SMOOTH_HALF + 1), np.int64)
    for h, row in enumerate(RESET_TAPS):
        taps[h, :h + 1] = row
    return taps


def flat_taps(widest=SMOOTH_HALF):
    """Flat windows of 2w + 1 bins, w = min(h, widest), normalized to 1.0 with the remainder at the centre."""
    taps = np.zeros((SMOOTH_HALF + 1, SMOOTH_HALF + 1), np.int64)
    for h in range(SMOOTH_HALF + 1):
        w = min(h, widest)
        base = TAP_ONE // (2 * w + 1)
        taps[h, :w + 1] = base
        taps[h, 0] = TAP_ONE - 2 * w * base
    return taps


@dataclass
class ChestSettings:
    smooth_en: int = 1
    smooth_taps: np.ndarray = field(default_factory=reset_taps)
    cp_long: int = 0


@dataclass
class ChannelEstimate:
    """Words on the natural grid, one row per antenna."""
    raw_re: np.ndarray
    raw_im: np.ndarray
    h_re: np.ndarray
    h_im: np.ndarray
    alpha: int
    theta: int
    delta: int
    slope_sum: tuple
    rotation_sum: tuple

    def pilots(self, pilot_bins):
        """Pilot estimates in ascending signed bin order, as the pilot queue emits them."""
        order = np.argsort(pilot_bins)
        n = np.mod(np.asarray(pilot_bins)[order], 512)
        return order, self.h_re[:, n], self.h_im[:, n]


def qpsk_signs(long_qpsk, n):
    codes = np.asarray(long_qpsk)[n]
    return 1 - 2 * (codes & 1), 1 - 2 * ((codes >> 1) & 1)


def strip_qpsk(y_re, y_im, s_i, s_q):
    """Y (sI - j sQ), exact."""
    return s_i * y_re + s_q * y_im, s_i * y_im - s_q * y_re


def normalized_angle(re, im):
    """Angle of a 32-bit complex sum through the normalizer and the CORDIC."""
    re = int(wrap(re, 32))
    im = int(wrap(im, 32))
    shift = 31
    for s in range(32):
        if not (-(1 << 31) <= (re << s) < (1 << 31) and -(1 << 31) <= (im << s) < (1 << 31)):
            shift = s - 1
            break
    x = (re << shift) >> 14
    y = (im << shift) >> 14
    return common.cordic_angle(x, y, 18, 16)


def used_bins():
    return np.concatenate([np.arange(-USED_HALF, 0), np.arange(1, USED_HALF + 1)])


def half_width(k):
    k = np.asarray(k)
    negative = np.minimum(SMOOTH_HALF, np.minimum(k + 200, -1 - k))
    positive = np.minimum(SMOOTH_HALF, np.minimum(k - 1, 200 - k))
    return np.where(k < 0, negative, positive)


def estimate(ls1_re, ls1_im, ls2_re, ls2_im, long_qpsk, settings, ant_mask=0xF):
    """Run both passes over the long symbols of every antenna.

    ls1 and ls2 are 16-bit bins on the natural grid, one row per antenna.
    Antennas outside ant_mask take part in no sum and keep zero words.
    """
    antennas = np.atleast_2d(ls1_re).shape[0]
    k = used_bins()
    n = np.mod(k, 512)
    s_i, s_q = qpsk_signs(long_qpsk, n)
    raw_re = np.zeros((antennas, 512), np.int64)
    raw_im = np.zeros((antennas, 512), np.int64)
    avg_re = np.zeros((antennas, 512), np.int64)
    avg_im = np.zeros((antennas, 512), np.int64)
    enabled = [a for a in range(antennas) if (ant_mask >> a) & 1]

    # LS1 pass: raw estimate and slope sum
    t_re = t_im = 0
    adjacent = (k[:-1] + 1 == k[1:])
    for a in enabled:
        p_re, p_im = strip_qpsk(as_int(ls1_re[a][n]), as_int(ls1_im[a][n]), s_i, s_q)
        r_re = saturate(round_shift(p_re, 1), 16)[0]
        r_im = saturate(round_shift(p_im, 1), 16)[0]
        raw_re[a, n] = r_re
        raw_im[a, n] = r_im
        lo_re, lo_im = r_re[:-1][adjacent], r_im[:-1][adjacent]
        hi_re, hi_im = r_re[1:][adjacent], r_im[1:][adjacent]
        t_re += int(np.sum(round_shift(hi_re * lo_re + hi_im * lo_im, 11)))
        t_im += int(np.sum(round_shift(hi_im * lo_re - hi_re * lo_im, 11)))
    alpha = normalized_angle(t_re, t_im)

    # LS2 pass: average and rotation sum
    u_re = u_im = 0
    for a in enabled:
        p_re, p_im = strip_qpsk(as_int(ls2_re[a][n]), as_int(ls2_im[a][n]), s_i, s_q)
        p_re, p_im = -p_re, -p_im
        r_re, r_im = raw_re[a, n], raw_im[a, n]
        avg_re[a, n] = saturate(round_shift(2 * r_re + p_re, 2), 16)[0]
        avg_im[a, n] = saturate(round_shift(2 * r_im + p_im, 2), 16)[0]
        u_re += int(np.sum(round_shift(p_re * r_re + p_im * r_im, 12)))
        u_im += int(np.sum(round_shift(p_im * r_re - p_re * r_im, 12)))
    theta = normalized_angle(u_re, u_im)
    delta = int(wrap(round_shift(theta * K_CONSTANT[settings.cp_long], 8), 32))

    # Smooth across frequency between the slope rotations
    if settings.smooth_en:
        h_re, h_im = smooth(avg_re, avg_im, alpha, settings.smooth_taps, enabled)
    else:
        h_re, h_im = avg_re, avg_im

    return ChannelEstimate(raw_re=raw_re, raw_im=raw_im, h_re=h_re, h_im=h_im, alpha=alpha,
                           theta=theta, delta=delta, slope_sum=(t_re, t_im), rotation_sum=(u_re, u_im))


def smooth(avg_re, avg_im, alpha, taps, enabled):
    """Remove the slope, filter each half band and restore the slope."""
    taps = np.asarray(as_int(taps))
    k = used_bins()
    n = np.mod(k, 512)
    psi = np.mod(-alpha * k, 1 << 16)
    cos, sin = common.sincos(psi)
    widths = half_width(k)
    out_re = np.zeros_like(avg_re)
    out_im = np.zeros_like(avg_im)
    position = {int(b): i for i, b in enumerate(k)}

    for a in enabled:
        a_re, a_im = avg_re[a, n], avg_im[a, n]
        x_re = round_shift(a_re * cos - a_im * sin, 14)
        x_im = round_shift(a_re * sin + a_im * cos, 14)
        f_re = np.zeros(len(k), np.int64)
        f_im = np.zeros(len(k), np.int64)
        for index, (b, h) in enumerate(zip(k, widths)):
            f_re[index] = taps[h, 0] * x_re[index]
            f_im[index] = taps[h, 0] * x_im[index]
            for j in range(1, h + 1):
                lo = position[int(b) - j]
                hi = position[int(b) + j]
                f_re[index] += taps[h, j] * (x_re[lo] + x_re[hi])
                f_im[index] += taps[h, j] * (x_im[lo] + x_im[hi])
        s_re = saturate(round_shift(f_re, TAP_FRAC), 17)[0]
        s_im = saturate(round_shift(f_im, TAP_FRAC), 17)[0]
        out_re[a, n] = saturate(round_shift(s_re * cos + s_im * sin, 14), 16)[0]
        out_im[a, n] = saturate(round_shift(s_im * cos - s_re * sin, 14), 16)[0]
    return out_re, out_im
