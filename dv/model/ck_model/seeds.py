"""Named random streams."""

import zlib

import numpy as np


def named_rng(name, *index):
    """Return a generator seeded from a stream name and optional integers."""
    key = [zlib.crc32(name.encode("ascii"))] + [int(i) for i in index]
    return np.random.default_rng(np.random.SeedSequence(key))
