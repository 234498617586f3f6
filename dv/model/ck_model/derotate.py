"""Derotator model."""

from dataclasses import dataclass

import numpy as np

from . import common
from .fixed import as_int, round_shift, saturate, wrap_unsigned

MOD32 = 1 << 32


@dataclass
class Rotation:
    """Phase, increment and correction version of every sample from the acquisition on."""
    first: int
    phase: np.ndarray
    increment: np.ndarray
    version: np.ndarray


def phase_track(first, count, incr, changes=()):
    """Accumulate the 32-bit phase of samples first .. first + count - 1.

    changes lists (boundary, delta) pairs: from sample boundary on the
    increment is lowered by delta and the version advances by one. A delta
    carries the measured frequency error, so the derotator subtracts it.
    """
    increment = np.full(count, int(wrap_unsigned(incr, 32)), np.int64)
    version = np.zeros(count, np.int64)
    for boundary, delta in sorted(changes):
        offset = max(0, boundary - first)
        increment[offset:] = wrap_unsigned(increment[offset:] - delta, 32)
        version[offset:] = (version[offset:] + 1) % 16
    phase = np.cumsum(increment) % MOD32
    return Rotation(first=first, phase=phase, increment=increment, version=version)


def rotate(samples, phase):
    """Multiply samples by the sine table's (cos + j sin) of the top 16 phase bits."""
    cos, sin = common.sincos(as_int(phase) >> 16)
    x_re = as_int(np.real(samples))
    x_im = as_int(np.imag(samples))
    y_re = saturate(round_shift(x_re * cos - x_im * sin, 14), 12)[0]
    y_im = saturate(round_shift(x_re * sin + x_im * cos, 14), 12)[0]
    return y_re + 1j * y_im


def derotate(samples, first, incr, changes=()):
    """Derotate every antenna from sample first on; earlier samples keep phase zero.

    Returns the derotated samples and the Rotation record.
    """
    samples = np.atleast_2d(samples)
    count = samples.shape[1] - first
    track = phase_track(first, count, incr, changes)
    out = samples.astype(complex).copy()
    for row in range(samples.shape[0]):
        out[row, first:] = rotate(samples[row, first:], track.phase)
    return out, track
