"""Bit-exact model of the bin store and the channel estimator."""

import math

import numpy as np

FFT_N = 512
PAIRS = FFT_N // 2
USED_HALF = 200
PASS_PAIRS = USED_HALF + 1
FIRST_PAIR = PAIRS - USED_HALF // 2
SMOOTH_HALF = 4
TAP_ONE = 256
FREQ_SCALE = {0: 29127, 1: 26214}
CORDIC_W = 18
CORDIC_ITER = 16


def rnd(value, shift):
    """Round half up: add 2^(shift-1), then shift right arithmetically."""
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def signed_bin(n):
    return n - FFT_N if n >= FFT_N // 2 else n


def is_used(k):
    return -USED_HALF <= k <= -1 or 1 <= k <= USED_HALF


def half_width(k):
    if not is_used(k):
        return 0
    if k < 0:
        room = min(k + USED_HALF, -1 - k)
    else:
        room = min(k - 1, USED_HALF - k)
    return min(SMOOTH_HALF, room)


def pass_bins():
    """Signed bins of the pass, two per pair, in the order they are read."""
    return [2 * c - USED_HALF + e for c in range(PASS_PAIRS) for e in range(2)]


def pass_pairs():
    return [(FIRST_PAIR + c) % PAIRS for c in range(PASS_PAIRS)]


# Sine table of the common blocks: point i is round(2^14 sin(pi i / 256)), i = 0..128
SINE_POINTS = [int(math.floor(16384 * math.sin(math.pi * i / 256) + 0.5)) for i in range(129)]


def sincos(phase):
    """Cosine and sine of a 16-bit unsigned phase, full scale 2^14."""
    phase &= 0xFFFF
    quadrant = phase >> 14
    index = (phase >> 7) & 0x7F
    frac = phase & 0x7F
    sin_base = SINE_POINTS[index]
    sin_diff = SINE_POINTS[index + 1] - SINE_POINTS[index]
    cos_base = SINE_POINTS[128 - index]
    cos_diff = SINE_POINTS[127 - index] - SINE_POINTS[128 - index]
    sin_value = sin_base + rnd(sin_diff * frac, 7)
    cos_value = cos_base + rnd(cos_diff * frac, 7)
    if quadrant == 0:
        return cos_value, sin_value
    if quadrant == 1:
        return -sin_value, cos_value
    if quadrant == 2:
        return -cos_value, -sin_value
    return sin_value, -cos_value


# Arctangent of 2^-i in turns, scaled by 2^22
CORDIC_ATAN = [524288, 309505, 163534, 83012, 41667, 20854, 10430, 5215, 2608, 1304,
               652, 326, 163, 81, 41, 20, 10, 5, 3, 1]


def cordic_angle(x, y, in_w=CORDIC_W, iterations=CORDIC_ITER):
    """Angle of (x, y) in turns, 2^16 to a turn, as the vectoring CORDIC gives it."""
    guard = 4
    z_w = 22
    xy_w = in_w + 2 + guard
    x <<= guard
    y <<= guard
    quarter = 1 << (z_w - 2)
    if x >= 0:
        z = 0
    elif y >= 0:
        x, y, z = y, -x, quarter
    else:
        x, y, z = -y, x, -quarter
    for i in range(iterations):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + CORDIC_ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - CORDIC_ATAN[i]
        x, y = wrap(x, xy_w), wrap(y, xy_w)
    z &= (1 << z_w) - 1
    return wrap((z >> 6) + ((z >> 5) & 1), 16)


def normalized_angle(total_re, total_im):
    """Normalize a 32-bit sum, keep its top 18 bits and take the CORDIC angle."""
    shift = 31
    for value in (total_re, total_im):
        spread = (value ^ (-1 if value < 0 else 0)) & 0x7FFFFFFF
        shift = min(shift, 31 - spread.bit_length())
    x = wrap(total_re << shift, 32) >> 14
    y = wrap(total_im << shift, 32) >> 14
    return cordic_angle(x, y)


def strip_qpsk(y_re, y_im, code, negate):
    """Y times (sI - j sQ), with both signs flipped for LS2."""
    s_i = -1 if code & 1 else 1
    s_q = -1 if code & 2 else 1
    if negate:
        s_i, s_q = -s_i, -s_q
    return s_i * y_re + s_q * y_im, s_i * y_im - s_q * y_re


def cmul_conj(a_re, a_im, b_re, b_im):
    return a_re * b_re + a_im * b_im, a_im * b_re - a_re * b_im


class ChestModel:
    """Runs both passes on bins given per antenna as integer arrays over n = 0..511."""

    def __init__(self, long_qpsk, taps, smooth_en=1, cp_long=0):
        self.long_qpsk = list(long_qpsk)
        self.taps = np.asarray(taps, dtype=np.int64)
        self.smooth_en = smooth_en
        self.cp_long = cp_long

    def ls1(self, y_re, y_im):
        """Raw estimate per antenna and bin, the slope sum and its angle."""
        num_ant = len(y_re)
        raw = [dict() for _ in range(num_ant)]
        for a in range(num_ant):
            for k in pass_bins():
                n = k % FFT_N
                if not is_used(k):
                    raw[a][k] = (0, 0)
                    continue
                p_re, p_im = strip_qpsk(int(y_re[a][n]), int(y_im[a][n]), self.long_qpsk[n], False)
                raw[a][k] = (sat(rnd(p_re, 1), 16), sat(rnd(p_im, 1), 16))
        total_re = total_im = 0
        for a in range(num_ant):
            for k in pass_bins():
                if is_used(k) and is_used(k + 1):
                    t_re, t_im = cmul_conj(*raw[a][k + 1], *raw[a][k])
                    total_re += rnd(t_re, 11)
                    total_im += rnd(t_im, 11)
        assert -(1 << 31) <= total_re < (1 << 31) and -(1 << 31) <= total_im < (1 << 31)
        self.raw = raw
        self.slope_sum = (total_re, total_im)
        self.alpha = normalized_angle(total_re, total_im)
        return raw

    def ls2(self, y_re, y_im):
        """Average, rotation sum, correction and the final estimate."""
        num_ant = len(y_re)
        average = [dict() for _ in range(num_ant)]
        total_re = total_im = 0
        for a in range(num_ant):
            for k in pass_bins():
                n = k % FFT_N
                if not is_used(k):
                    average[a][k] = (0, 0)
                    continue
                p_re, p_im = strip_qpsk(int(y_re[a][n]), int(y_im[a][n]), self.long_qpsk[n], True)
                r_re, r_im = self.raw[a][k]
                average[a][k] = (sat(rnd(2 * r_re + p_re, 2), 16), sat(rnd(2 * r_im + p_im, 2), 16))
                t_re, t_im = cmul_conj(p_re, p_im, r_re, r_im)
                total_re += rnd(t_re, 12)
                total_im += rnd(t_im, 12)
        assert -(1 << 31) <= total_re < (1 << 31) and -(1 << 31) <= total_im < (1 << 31)
        self.average = average
        self.rotation_sum = (total_re, total_im)
        self.theta = normalized_angle(total_re, total_im)
        self.delta = rnd(self.theta * FREQ_SCALE[self.cp_long], 8)
        self.final = [self.smooth(average[a]) for a in range(num_ant)]
        return self.final

    def smooth(self, average):
        alpha = self.alpha if self.smooth_en else 0
        bins = pass_bins()
        phase = {}
        flat = {}
        for k in bins:
            phase[k] = (-alpha * k) & 0xFFFF
            c, s = sincos(phase[k])
            a_re, a_im = average[k]
            x_re = rnd(a_re * c - a_im * s, 14)
            x_im = rnd(a_im * c + a_re * s, 14)
            assert -(1 << 16) <= x_re < (1 << 16) and -(1 << 16) <= x_im < (1 << 16)
            flat[k] = (x_re, x_im)
        result = {}
        for k in bins:
            h = half_width(k)
            coef = [0] * (SMOOTH_HALF + 1)
            if self.smooth_en:
                coef[:h + 1] = [int(wrap(int(v), 10)) for v in self.taps[h][:h + 1]]
            else:
                coef[0] = TAP_ONE
            f_re = f_im = 0
            for j in range(SMOOTH_HALF + 1):
                if j == 0:
                    pair_re, pair_im = flat[k]
                else:
                    below = flat.get(k - j, (0, 0))
                    above = flat.get(k + j, (0, 0))
                    pair_re = below[0] + above[0]
                    pair_im = below[1] + above[1]
                f_re += coef[j] * pair_re
                f_im += coef[j] * pair_im
            s_re = sat(rnd(f_re, 8), 17)
            s_im = sat(rnd(f_im, 8), 17)
            c, s = sincos(phase[k])
            result[k] = (sat(rnd(s_re * c + s_im * s, 14), 16), sat(rnd(s_im * c - s_re * s, 14), 16))
        return result

    def pilot_estimates(self, pilot_table):
        """Pilot estimates in write order (ascending signed bin) as (entry, per-antenna values)."""
        entry_of = {n: j for j, (n, _) in enumerate(pilot_table)}
        out = []
        for k in pass_bins():
            n = k % FFT_N
            if is_used(k) and n in entry_of:
                out.append((entry_of[n], [self.final[a][k] for a in range(len(self.final))]))
        return out


def bitrev8(value):
    return int(f"{value:08b}"[::-1], 2)


def fft_order():
    """Pair numbers k in the order the FFT delivers them."""
    return [bitrev8(i) for i in range(PAIRS)]


def pilot_copies(y_re, y_im, pilot_mask, pilot_table):
    """Pilots of one symbol in write order: (entry, per-antenna (re, im))."""
    entry_of = {n: j for j, (n, _) in enumerate(pilot_table)}
    out = []
    for k in fft_order():
        for e in range(2):
            n = k + 256 * e
            if pilot_mask[n]:
                out.append((entry_of[n], [(int(y_re[a][n]), int(y_im[a][n])) for a in range(len(y_re))]))
    return out
