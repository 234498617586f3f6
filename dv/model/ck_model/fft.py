"""Streaming FFT model."""

from dataclasses import dataclass

import numpy as np

from .fixed import as_int, round_shift, saturate

FFT_N = 512
LANE_N = 256
LANE_W = 18
OUT_W = 16
TWIDDLE_ONE = 1 << 16
LATENCY = 302
DEFAULT_SCHEDULE = 0x155


def bitrev(values, bits):
    values = as_int(values)
    out = np.zeros_like(values)
    for bit in range(bits):
        out |= ((values >> bit) & 1) << (bits - 1 - bit)
    return out


def twiddle_table():
    """Entry e holds round-half-up of 2^16 (cos, -sin) of 2 pi e / 512."""
    angle = 2 * np.pi * np.arange(FFT_N) / FFT_N
    re = np.floor(TWIDDLE_ONE * np.cos(angle) + 0.5).astype(np.int64)
    im = np.floor(-TWIDDLE_ONE * np.sin(angle) + 0.5).astype(np.int64)
    return re, im


def schedule_bits(schedule):
    return [(schedule >> s) & 1 for s in range(9)]


def block_exponent(schedule):
    return sum(schedule_bits(schedule))


def error_bound(schedule):
    """Worst complex error of a bin in output LSBs for a schedule, without saturation."""
    shift = schedule_bits(schedule)
    half = np.sqrt(2.0) / 2.0

    # Use the exact half-LSB magnitude, which the document rounds to 0.71
    bound = half
    for s in range(8):
        stage_error = half * shift[s] + (2.0 + half if s % 2 == 1 else 0.0)
        later_shifts = sum(shift[s + 1:])
        bound += stage_error * 2.0 ** (6 - s - later_shifts)
    return bound


class _Rounder:
    """Apply R(v, n, W) and remember whether any value of a symbol saturated."""

    def __init__(self, symbols):
        self.overflow = np.zeros(symbols, bool)

    def __call__(self, values, shift, width):
        rounded, clipped = saturate(round_shift(values, shift), width)
        self.overflow |= clipped.reshape(len(self.overflow), -1).any(axis=1)
        return rounded


def _rotate(re, im, exponent, table, rounder):
    wr = table[0][exponent]
    wi = table[1][exponent]
    out_re = rounder(re * wr - im * wi, 16, LANE_W)
    out_im = rounder(re * wi + im * wr, 16, LANE_W)
    return out_re, out_im


def _lane(re, im, shift, table, rounder):
    """Stages 0 to 7 of one lane over a batch of 256-position blocks."""
    symbols = re.shape[0]
    p = np.arange(LANE_N)
    for s in range(8):
        span = 1 << (7 - s)
        shape = (symbols, LANE_N // (2 * span), 2, span)
        vr = re.reshape(shape)
        vi = im.reshape(shape)
        ar, ai = vr[:, :, 0, :], vi[:, :, 0, :]
        br, bi = vr[:, :, 1, :], vi[:, :, 1, :]

        # Turn b by -j in the odd stages where bit 8 - s of p is set
        if s % 2 == 1:
            turn = (np.arange(shape[1]) & 1).astype(bool)[None, :, None]
            br, bi = np.where(turn, bi, br), np.where(turn, -br, bi)

        out_r = np.stack([rounder(ar + br, shift[s], LANE_W), rounder(ar - br, shift[s], LANE_W)], axis=2)
        out_i = np.stack([rounder(ai + bi, shift[s], LANE_W), rounder(ai - bi, shift[s], LANE_W)], axis=2)
        re = out_r.reshape(symbols, LANE_N)
        im = out_i.reshape(symbols, LANE_N)

        # Rotate after stages 1, 3 and 5
        if s in (1, 3, 5):
            h = 8 - s
            low = p % (1 << (h - 1))
            pair = ((p >> h) & 1) + 2 * ((p >> (h - 1)) & 1)
            exponent = low * pair * (1 << (8 - h))
            re, im = _rotate(re, im, exponent[None, :], table, rounder)
    return re, im


@dataclass
class FftResult:
    """Bins in natural order, one row per symbol, and per-symbol flags."""
    re: np.ndarray
    im: np.ndarray
    overflow: np.ndarray
    exponent: int

    @property
    def bins(self):
        return self.re + 1j * self.im


def fft(re, im, schedule=DEFAULT_SCHEDULE):
    """Transform windows of 512 integer samples, one row per window."""
    re = np.atleast_2d(as_int(re))
    im = np.atleast_2d(as_int(im))
    symbols = re.shape[0]
    shift = schedule_bits(schedule)
    table = twiddle_table()
    rounder = _Rounder(symbols)

    # Split into lanes scaled to the 18-bit word
    even_re, even_im = _lane(re[:, 0::2] * 64, im[:, 0::2] * 64, shift, table, rounder)
    odd_re, odd_im = _lane(re[:, 1::2] * 64, im[:, 1::2] * 64, shift, table, rounder)

    # Combine the lanes in the final stage
    k = bitrev(np.arange(LANE_N), 8)
    odd_re, odd_im = _rotate(odd_re, odd_im, k[None, :], table, rounder)
    final = 2 + shift[8]
    low_re = rounder(even_re + odd_re, final, OUT_W)
    low_im = rounder(even_im + odd_im, final, OUT_W)
    high_re = rounder(even_re - odd_re, final, OUT_W)
    high_im = rounder(even_im - odd_im, final, OUT_W)

    # Put the bins in natural order
    out_re = np.zeros((symbols, FFT_N), np.int64)
    out_im = np.zeros((symbols, FFT_N), np.int64)
    out_re[:, k] = low_re
    out_im[:, k] = low_im
    out_re[:, k + LANE_N] = high_re
    out_im[:, k + LANE_N] = high_im
    return FftResult(re=out_re, im=out_im, overflow=rounder.overflow, exponent=block_exponent(schedule))


def output_stream(result, symbol=0):
    """Per-cycle output of one symbol: pair number k, bin k and bin k + 256."""
    k = bitrev(np.arange(LANE_N), 8)
    low = result.re[symbol, k] + 1j * result.im[symbol, k]
    high = result.re[symbol, k + LANE_N] + 1j * result.im[symbol, k + LANE_N]
    return k, low, high
