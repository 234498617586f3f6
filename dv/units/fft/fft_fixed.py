"""Bit-exact model of the streaming FFT arithmetic."""

import numpy as np

FFT_N = 512
PAIRS = FFT_N // 2
LANE_STAGES = 8
STAGES = 9
IN_W = 12
DATA_W = 18
OUT_W = 16
IN_ALIGN = 6
OUT_FRAC = 2
TW_W = 18
TW_FRAC = 16
ROTATE_STAGES = (1, 3, 5)


def bit_reverse(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def twiddle(exponent):
    """W512^e as integers (re, im) scaled by 2^16, rounded half up."""
    angle = 2.0 * np.pi * (exponent % FFT_N) / FFT_N
    scale = float(1 << TW_FRAC)
    re = int(np.floor(np.cos(angle) * scale + 0.5))
    im = int(np.floor(-np.sin(angle) * scale + 0.5))
    return re, im


TWIDDLE_TABLE = np.array([twiddle(e) for e in range(FFT_N)], dtype=np.int64)


def saturate(value, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    clipped = np.clip(value, low, high)
    return clipped, bool(np.any(clipped != value))


def round_shift(value, shift):
    """Add half of the dropped part, then shift right arithmetically."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def rotate_exponents(stage):
    """Twiddle exponent (W512) for each stream position after lane stage 1, 3 or 5."""
    top = 8 - stage
    positions = np.arange(PAIRS)
    k1 = (positions >> top) & 1
    k2 = (positions >> (top - 1)) & 1
    n3 = positions & ((1 << (top - 1)) - 1)
    return (n3 * (k1 + 2 * k2)) << (8 - top)


def final_exponents():
    return np.array([bit_reverse(j, 8) for j in range(PAIRS)])


def multiply(re, im, exponents):
    """Complex multiply by the twiddle table, round and saturate to DATA_W."""
    w_re = TWIDDLE_TABLE[exponents, 0]
    w_im = TWIDDLE_TABLE[exponents, 1]
    p_re = re * w_re - im * w_im
    p_im = re * w_im + im * w_re
    y_re, sat_re = saturate(round_shift(p_re, TW_FRAC), DATA_W)
    y_im, sat_im = saturate(round_shift(p_im, TW_FRAC), DATA_W)
    return y_re, y_im, sat_re or sat_im


def lane_stage(re, im, stage, shift):
    """One radix-2 stage of the 256-point lane FFT on stream positions."""
    span = 1 << (7 - stage)
    positions = np.arange(PAIRS)
    upper = (positions & span) == 0
    first = positions[upper]
    a_re, a_im = re[first], im[first]
    b_re, b_im = re[first + span], im[first + span]
    if stage % 2 == 1:
        rotate = ((first >> (8 - stage)) & 1) == 1
        b_re, b_im = np.where(rotate, b_im, b_re), np.where(rotate, -b_re, b_im)
    out_re = np.empty_like(re)
    out_im = np.empty_like(im)
    sat = False
    for target, value_re, value_im in (
        (first, a_re + b_re, a_im + b_im),
        (first + span, a_re - b_re, a_im - b_im),
    ):
        y_re, s_re = saturate(round_shift(value_re, shift), DATA_W)
        y_im, s_im = saturate(round_shift(value_im, shift), DATA_W)
        out_re[target] = y_re
        out_im[target] = y_im
        sat = sat or s_re or s_im
    return out_re, out_im, sat


def fft_symbol(samples, schedule):
    """Run one window.

    samples: complex integer array of 512 time samples (12-bit I/Q).
    schedule: 9-bit shift schedule, bit s for stage s.
    Returns (pairs, exponent, overflow) where pairs[j] = (k, bin k, bin k+256)
    for output cycle j, bins as complex integers.
    """
    shifts = [(schedule >> s) & 1 for s in range(STAGES)]
    x_re = np.asarray(np.real(samples), dtype=np.int64)
    x_im = np.asarray(np.imag(samples), dtype=np.int64)
    overflow = False
    lanes = []
    for lane in range(2):
        re = x_re[lane::2] << IN_ALIGN
        im = x_im[lane::2] << IN_ALIGN
        for stage in range(LANE_STAGES):
            re, im, sat = lane_stage(re, im, stage, shifts[stage])
            overflow = overflow or sat
            if stage in ROTATE_STAGES:
                re, im, sat = multiply(re, im, rotate_exponents(stage))
                overflow = overflow or sat
        lanes.append((re, im))
    (e_re, e_im), (o_re, o_im) = lanes
    o_re, o_im, sat = multiply(o_re, o_im, final_exponents())
    overflow = overflow or sat
    final_shift = OUT_FRAC + shifts[8]
    bins = []
    for value_re, value_im in ((e_re + o_re, e_im + o_im), (e_re - o_re, e_im - o_im)):
        y_re, s_re = saturate(round_shift(value_re, final_shift), OUT_W)
        y_im, s_im = saturate(round_shift(value_im, final_shift), OUT_W)
        overflow = overflow or s_re or s_im
        bins.append(y_re + 1j * y_im)
    ks = final_exponents()
    pairs = [(int(ks[j]), bins[0][j], bins[1][j]) for j in range(PAIRS)]
    return pairs, sum(shifts), overflow


def natural_bins(pairs):
    """Reorder the output pairs into a natural-order array of 512 bins."""
    result = np.zeros(FFT_N, dtype=complex)
    for k, low, high in pairs:
        result[k] = low
        result[k + PAIRS] = high
    return result


def output_scale(exponent):
    """Gain from numpy.fft.fft of the 12-bit samples to the output bins."""
    return 2.0 ** (IN_ALIGN - OUT_FRAC - exponent)


def error_bound(schedule):
    """Worst-case magnitude of (output - scaled exact DFT), in output LSB."""
    shifts = [(schedule >> s) & 1 for s in range(STAGES)]
    half = np.sqrt(2.0) / 2.0
    coefficient = np.sqrt(2.0) * 2.0 ** (-TW_FRAC - 1) * np.sqrt(2.0) * 2.0 ** (DATA_W - 1)
    rotate_error = half + coefficient
    bound = half
    for stage in range(LANE_STAGES):
        source = half * shifts[stage]
        if stage in ROTATE_STAGES or stage == LANE_STAGES - 1:
            source += rotate_error
        later = sum(shifts[stage + 1:])
        bound += source * 2.0 ** (8 - stage - later - OUT_FRAC)
    return bound
