"""Bin store model."""

import numpy as np

from .fft import bitrev

PAIRS = 256


def bank(n):
    n = np.asarray(n)
    return (n & 1) ^ ((n >> 8) & 1)


def address(n):
    return (np.asarray(n) >> 1) & 0xFF


def read_pair(bins, m):
    """Bins 2m and 2m + 1 of a stored symbol."""
    return bins[..., 2 * m], bins[..., 2 * m + 1]


def pilot_order(pilot_mask, pilot_bins):
    """Pilot table entries in the order the store copies them out.

    The FFT writes pair k = bitrev8(j) in output cycle j, bin k before bin
    k + 256, and a pilot leaves in that write order.
    """
    entry = {int(b) % 512: j for j, b in enumerate(pilot_bins)}
    order = []
    for k in bitrev(np.arange(PAIRS), 8):
        for n in (int(k), int(k) + PAIRS):
            if pilot_mask[n]:
                order.append(entry[n])
    return order
