"""Shared arithmetic blocks."""

import numpy as np

from .fixed import as_int, wrap

ANGLE_GUARD = 6
VECTOR_GUARD = 4
ANGLE_TABLE = [524288, 309505, 163534, 83012, 41667, 20854, 10430, 5215, 2608, 1304,
               652, 326, 163, 81, 41, 20, 10, 5, 3, 1]
QUARTER = 1 << 20


def cordic(x, y, in_w, iterations):
    """Vectoring CORDIC: 16-bit angle in turns and magnitude times the gain."""
    x = int(x)
    y = int(y)
    if not (-(1 << (in_w - 1)) <= x < (1 << (in_w - 1)) and -(1 << (in_w - 1)) <= y < (1 << (in_w - 1))):
        raise ValueError("CORDIC input wider than IN_W")

    # Pre-rotate into the right half plane
    if x >= 0:
        xi, yi, z = x << VECTOR_GUARD, y << VECTOR_GUARD, 0
    elif y >= 0:
        xi, yi, z = y << VECTOR_GUARD, -x << VECTOR_GUARD, QUARTER
    else:
        xi, yi, z = -y << VECTOR_GUARD, x << VECTOR_GUARD, -QUARTER

    # Iterate toward the x axis
    for i in range(iterations):
        if yi >= 0:
            xi, yi, z = xi + (yi >> i), yi - (xi >> i), z + ANGLE_TABLE[i]
        else:
            xi, yi, z = xi - (yi >> i), yi + (xi >> i), z - ANGLE_TABLE[i]

    angle = int(wrap((z + (1 << (ANGLE_GUARD - 1))) >> ANGLE_GUARD, 16))
    magnitude = (xi + (1 << (VECTOR_GUARD - 1))) >> VECTOR_GUARD
    return angle, magnitude


def cordic_angle(x, y, in_w, iterations):
    return cordic(x, y, in_w, iterations)[0]


def sine_table():
    k = np.arange(129)
    return np.floor(16384 * np.sin(np.pi * k / 256) + 0.5).astype(np.int64)


_TABLE = sine_table()


def sincos(phase):
    """Cosine and sine of 16-bit unsigned phases, full scale 2^14."""
    phase = as_int(phase) & 0xFFFF
    q = phase >> 14
    k = (phase >> 7) & 127
    f = phase & 127
    t = _TABLE
    s = t[k] + (((t[k + 1] - t[k]) * f + 64) >> 7)
    c = t[128 - k] + (((t[127 - k] - t[128 - k]) * f + 64) >> 7)
    out_cos = np.select([q == 0, q == 1, q == 2], [c, -s, -c], s)
    out_sin = np.select([q == 0, q == 1, q == 2], [s, c, -s], -c)
    return out_cos, out_sin
