"""Bit-exact model of the equalizer arithmetic, written from its section of
the arithmetic specification, and a floating-point reference."""

import math

import numpy as np

FFT_N = 512
USED_HALF = 200
NUM_PAIRS = USED_HALF + 1
FIRST_PAIR = (FFT_N - USED_HALF) // 2
BEATS_PER_SYMBOL = 192
SEED_TABLE = [(2 * 65536 + 129 + 2 * i) // (2 * (129 + 2 * i)) for i in range(64)]

# Quarter-wave sine points of the shared sine table, round(2^14 sin(pi k / 256))
SINE_POINTS = [int(math.floor(16384 * math.sin(math.pi * k / 256) + 0.5)) for k in range(129)]


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    high = (1 << (width - 1)) - 1
    return max(-high - 1, min(high, value))


def sincos(phase):
    """Cosine and sine of a 16-bit phase from the shared quarter-wave table
    with linear interpolation (common blocks' section)."""
    quadrant = (phase >> 14) & 3
    index = (phase >> 7) & 127
    frac = phase & 127
    sin_lo, sin_hi = SINE_POINTS[index], SINE_POINTS[index + 1]
    cos_lo, cos_hi = SINE_POINTS[127 - index], SINE_POINTS[128 - index]
    sin_value = sin_lo + rnd((sin_hi - sin_lo) * frac, 7)
    cos_value = cos_hi + rnd((cos_lo - cos_hi) * frac, 7)
    if quadrant == 0:
        return cos_value, sin_value
    if quadrant == 1:
        return -sin_value, cos_value
    if quadrant == 2:
        return -cos_value, -sin_value
    return sin_value, -cos_value


def rotation_phase(phase, slope, k):
    angle = ((phase << 8) + 128 + slope * k) % (1 << 24)
    return angle >> 8


def reciprocal(mant):
    """Seed and two Newton-Raphson steps, 1/M with 17 fraction bits."""
    index = (mant >> 11) & 63
    recip = SEED_TABLE[index] << 8
    for _ in range(2):
        t = (mant * recip) >> 17
        error = (1 << 18) - t
        recip = (recip * error) >> 17
    return recip


def equalize_bin(bins, chans, ant_mask, out_scale, weight_scale, block_exp, phase, slope, k):
    """One bin: bins and chans are lists of (re, im) per antenna."""
    num_re = num_im = den = 0
    for a, ((y_re, y_im), (h_re, h_im)) in enumerate(zip(bins, chans)):
        if not (ant_mask >> a) & 1:
            continue
        num_re += (y_re * h_re + y_im * h_im) >> 3
        num_im += (y_im * h_re - y_re * h_im) >> 3
        den += (h_re * h_re + h_im * h_im) >> 3
    if den == 0:
        return 0, 0, 0
    s = den.bit_length() - 1
    mant = (den << (17 - s)) if s <= 17 else (den >> (s - 17))
    nq = []
    for part in (num_re, num_im):
        value = (part << (14 - s)) if s <= 14 else (part >> (s - 14))
        nq.append(sat(value, 20))
    recip = reciprocal(mant)
    gain = (recip * out_scale) >> 7
    cos_value, sin_value = sincos(rotation_phase(phase, slope, k))
    rot_re = rnd(nq[0] * cos_value + nq[1] * sin_value, 14)
    rot_im = rnd(nq[1] * cos_value - nq[0] * sin_value, 14)
    out_i = sat(rnd(rot_re * gain, 17), 16)
    out_q = sat(rnd(rot_im * gain, 17), 16)
    product = mant * weight_scale
    exponent = s + 2 * block_exp - 41
    scaled = product << exponent if exponent >= 0 else product >> -exponent
    weight = min(255, scaled)
    return out_i, out_q, weight


def data_bins(pilot_bins):
    """Signed data bins in output order."""
    pilots = {k % FFT_N for k in pilot_bins}
    return [k for k in range(-USED_HALF, USED_HALF + 1) if k != 0 and k % FFT_N not in pilots]


def equalize_symbol(y, h, ant_mask, out_scale, weight_scale, block_exp, phase, slope, pilot_bins):
    """y and h are integer arrays [antenna][bin][re, im] indexed by FFT bin.
    Returns the 384 data subcarriers as (i, q, weight) in output order."""
    result = []
    for k in data_bins(pilot_bins):
        n = k % FFT_N
        bins = [(int(y[a][n][0]), int(y[a][n][1])) for a in range(len(y))]
        chans = [(int(h[a][n][0]), int(h[a][n][1])) for a in range(len(h))]
        result.append(
            equalize_bin(bins, chans, ant_mask, out_scale, weight_scale, block_exp, phase, slope, k)
        )
    return result


def float_equalize(y, h, ant_mask, phase_turns, slope_turns):
    """Floating-point maximum-ratio combining and de-rotation, per FFT bin."""
    y = np.asarray(y, dtype=float)
    h = np.asarray(h, dtype=float)
    yc = y[..., 0] + 1j * y[..., 1]
    hc = h[..., 0] + 1j * h[..., 1]
    mask = np.array([(ant_mask >> a) & 1 for a in range(y.shape[0])], dtype=float)[:, None]
    num = np.sum(mask * yc * np.conj(hc), axis=0)
    den = np.sum(mask * np.abs(hc) ** 2, axis=0)
    k = np.arange(FFT_N)
    k = np.where(k < FFT_N // 2, k, k - FFT_N)
    with np.errstate(divide="ignore", invalid="ignore"):
        x = np.where(den > 0, num / den, 0)
    return x * np.exp(-2j * np.pi * (phase_turns + slope_turns * k))
