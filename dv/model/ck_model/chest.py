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

# Default windows of each set, one row per half-width h, taps c(h, 0) to c(h, 8):
# set 0 flat over 8 samples about the centre, set 1 over 16, set 2 over 32
RESET_SET_0 = (
    (680, 385, 159, 2, -91, -122, -94, -13, 118),
    (309, 319, 109, 39, -9, -35, -38, -17, 28),
    (204, 198, 177, 88, 45, 8, -19, -30, -22),
    (201, 186, 137, 55, 108, 54, 4, -37, -62),
    (212, 198, 151, 73, -35, 93, 35, -21, -69),
    (200, 190, 157, 102, 26, -70, 62, 5, -53),
    (181, 171, 149, 113, 63, 0, -76, 31, -28),
    (158, 152, 137, 113, 79, 37, -14, -71, 0),
    (140, 136, 126, 108, 84, 54, 19, -21, -64),
)
RESET_SET_1 = (
    (848, 304, 6, -105, -91, -16, 56, 65, -43),
    (324, 306, 139, 49, -19, -55, -54, -18, 46),
    (348, 270, 32, 178, 40, -65, -107, -60, 86),
    (324, 278, 143, -80, 80, -7, -55, -43, 43),
    (266, 241, 169, 56, -89, 33, -19, -30, 20),
    (235, 216, 162, 85, 0, -69, 12, -22, 11),
    (231, 211, 158, 83, 8, -39, -24, -5, 4),
    (230, 210, 160, 88, 13, -43, -51, 20, 0),
    (214, 199, 159, 100, 34, -25, -57, -43, 38),
)
RESET_SET_2 = (
    (840, 302, 2, -104, -83, -6, 58, 56, -41),
    (350, 301, 142, 28, -43, -60, -32, 11, 26),
    (386, 290, 9, 135, 4, -68, -68, -14, 51),
    (336, 285, 139, -85, 62, -15, -46, -26, 35),
    (284, 251, 163, 40, -86, 40, -30, -39, 33),
    (274, 243, 157, 49, -34, -41, 19, -42, 25),
    (274, 243, 161, 54, -36, -63, 16, -8, 8),
    (258, 231, 165, 75, -12, -65, -54, 43, 0),
    (234, 214, 163, 92, 17, -41, -63, -35, 48),
)
RESET_TAPS = (RESET_SET_0, RESET_SET_1, RESET_SET_2)
SMOOTH_SETS = len(RESET_TAPS)

# Coherence thresholds t1 and t2, fractions of 2^16
RESET_THRESHOLDS = (64946, 64555)
THRESHOLD_FRAC = 16
SPREAD_SUM_W = 48
COHERENCE_W = 18
COHERENCE_SHIFT = SPREAD_SUM_W - COHERENCE_W + 1


def reset_taps():
    """Register reset windows, indexed [set][half-width][tap]."""
    return np.array(RESET_TAPS, np.int64)


def flat_taps(widest=SMOOTH_HALF):
    """Symmetric flat windows of 2w + 1 bins, w = min(h, widest), in every set, normalized with the remainder at the centre."""
    taps = np.zeros((SMOOTH_HALF + 1, SMOOTH_HALF + 1), np.int64)
    for h in range(SMOOTH_HALF + 1):
        w = min(h, widest)
        base = TAP_ONE // (2 * w + 1)
        taps[h, :w + 1] = base
        taps[h, 0] = TAP_ONE - 2 * w * base
    return np.tile(taps, (SMOOTH_SETS, 1, 1))


@dataclass
class ChestSettings:
    smooth_en: int = 1
    smooth_taps: np.ndarray = field(default_factory=reset_taps)
    smooth_thr: tuple = RESET_THRESHOLDS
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
    spread_sum: tuple = (0, 0, 0, 0)
    smooth_set: int = 0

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


def direction(k):
    """Side of the one-sided taps: +1 above the lower band edge and DC, -1 below DC and the upper band edge."""
    k = np.asarray(k)
    upward = ((k >= -USED_HALF) & (k <= -USED_HALF + SMOOTH_HALF - 1)) | ((k >= 1) & (k <= SMOOTH_HALF))
    return np.where(upward, 1, -1)


def fits(value, width):
    return -(1 << (width - 1)) <= value < 1 << (width - 1)


def normalize_shift(re, im):
    """Largest s of 0 to 47 for which both parts shifted left by s fit in 48 signed bits."""
    shift = 0
    while shift < SPREAD_SUM_W - 1 and fits(re << (shift + 1), SPREAD_SUM_W) and fits(im << (shift + 1), SPREAD_SUM_W):
        shift += 1
    return shift


def choose_set(c1_re, c1_im, c2_re, c2_im, thresholds):
    """Number of thresholds that the coherence |C2| / |C1| falls below, by the normalized comparison."""
    shift = normalize_shift(int(c1_re), int(c1_im))
    half = 1 << (COHERENCE_W - 1)
    n1_re = (int(c1_re) << shift) >> COHERENCE_SHIFT
    n1_im = (int(c1_im) << shift) >> COHERENCE_SHIFT
    n2_re = min(max((int(c2_re) << shift) >> COHERENCE_SHIFT, -half), half - 1)
    n2_im = min(max((int(c2_im) << shift) >> COHERENCE_SHIFT, -half), half - 1)
    m1 = n1_re * n1_re + n1_im * n1_im
    m2 = n2_re * n2_re + n2_im * n2_im
    below = 0
    for threshold in thresholds:
        limit = ((int(threshold) ** 2) >> THRESHOLD_FRAC) * (m1 >> THRESHOLD_FRAC)
        below += m2 < limit
    return below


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

    # LS1 pass: raw estimate, slope sum and spread sums
    t_re = t_im = 0
    c1_re = c1_im = c2_re = c2_im = 0
    adjacent = (k[:-1] + 1 == k[1:])
    apart = (k[:-2] + 2 == k[2:])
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
        c1_re += int(np.sum(hi_re * lo_re + hi_im * lo_im))
        c1_im += int(np.sum(hi_im * lo_re - hi_re * lo_im))
        lo_re, lo_im = r_re[:-2][apart], r_im[:-2][apart]
        hi_re, hi_im = r_re[2:][apart], r_im[2:][apart]
        c2_re += int(np.sum(hi_re * lo_re + hi_im * lo_im))
        c2_im += int(np.sum(hi_im * lo_re - hi_re * lo_im))
    alpha = normalized_angle(t_re, t_im)
    smooth_set = choose_set(c1_re, c1_im, c2_re, c2_im, settings.smooth_thr)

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

    # Smooth across frequency between the slope rotations, with the chosen set
    if settings.smooth_en:
        h_re, h_im = smooth(avg_re, avg_im, alpha, np.asarray(settings.smooth_taps)[smooth_set], enabled)
    else:
        h_re, h_im = avg_re, avg_im

    return ChannelEstimate(raw_re=raw_re, raw_im=raw_im, h_re=h_re, h_im=h_im, alpha=alpha,
                           theta=theta, delta=delta, slope_sum=(t_re, t_im), rotation_sum=(u_re, u_im),
                           spread_sum=(c1_re, c1_im, c2_re, c2_im), smooth_set=smooth_set)


def smooth(avg_re, avg_im, alpha, taps, enabled):
    """Remove the slope, filter each half band with one set's windows and restore the slope."""
    taps = np.asarray(as_int(taps))
    k = used_bins()
    n = np.mod(k, 512)
    psi = np.mod(-alpha * k, 1 << 16)
    cos, sin = common.sincos(psi)
    widths = half_width(k)
    sides = direction(k)
    out_re = np.zeros_like(avg_re)
    out_im = np.zeros_like(avg_im)
    position = {int(b): i for i, b in enumerate(k)}

    for a in enabled:
        a_re, a_im = avg_re[a, n], avg_im[a, n]
        x_re = round_shift(a_re * cos - a_im * sin, 14)
        x_im = round_shift(a_re * sin + a_im * cos, 14)
        f_re = np.zeros(len(k), np.int64)
        f_im = np.zeros(len(k), np.int64)
        for index, (b, h, d) in enumerate(zip(k, widths, sides)):
            f_re[index] = taps[h, 0] * x_re[index]
            f_im[index] = taps[h, 0] * x_im[index]
            for j in range(1, h + 1):
                lo = position[int(b) - j]
                hi = position[int(b) + j]
                f_re[index] += taps[h, j] * (x_re[lo] + x_re[hi])
                f_im[index] += taps[h, j] * (x_im[lo] + x_im[hi])

            # Continue on the open side alone past the symmetric part
            for j in range(h + 1, SMOOTH_HALF + 1):
                far = position[int(b) + int(d) * j]
                f_re[index] += taps[h, j] * x_re[far]
                f_im[index] += taps[h, j] * x_im[far]
        s_re = saturate(round_shift(f_re, TAP_FRAC), 17)[0]
        s_im = saturate(round_shift(f_im, TAP_FRAC), 17)[0]
        out_re[a, n] = saturate(round_shift(s_re * cos + s_im * sin, 14), 16)[0]
        out_im[a, n] = saturate(round_shift(s_im * cos - s_re * sin, 14), 16)[0]
    return out_re, out_im
