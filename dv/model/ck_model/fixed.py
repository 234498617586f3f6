"""Integer arithmetic helpers."""

import numpy as np


def as_int(values):
    return np.asarray(values, dtype=np.int64)


def round_shift(values, shift):
    """Round half up: add 2^(shift-1), then shift right arithmetically."""
    values = as_int(values)
    if shift <= 0:
        return values << -shift
    return (values + (1 << (shift - 1))) >> shift


def floor_shift(values, shift):
    """Truncate toward minus infinity by an arithmetic right shift."""
    values = as_int(values)
    if shift <= 0:
        return values << -shift
    return values >> shift


def saturate(values, width):
    """Clamp to the signed range of width bits, returning the value and a flag per element."""
    values = as_int(values)
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    clipped = np.clip(values, low, high)
    return clipped, clipped != values


def saturate_unsigned(values, width):
    values = as_int(values)
    clipped = np.clip(values, 0, (1 << width) - 1)
    return clipped, clipped != values


def wrap(values, width):
    """Two's complement wrap to width bits."""
    values = as_int(values)
    mask = (1 << width) - 1
    values = values & mask
    return np.where(values >= (1 << (width - 1)), values - (1 << width), values)


def wrap_unsigned(values, width):
    return as_int(values) & ((1 << width) - 1)


def split(samples):
    """Integer real and imaginary parts of a complex array with integer values."""
    samples = np.asarray(samples)
    return as_int(np.round(samples.real)), as_int(np.round(samples.imag))
