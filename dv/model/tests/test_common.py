"""Shared arithmetic blocks."""

import math

import numpy as np
import pytest

from ck_model import common

GAIN = 1.646760


def angle_bound(iterations, radius):
    return (math.atan(2.0 ** (1 - iterations)) / (2 * math.pi) + iterations * 2.0 ** -23
            + (iterations + 1) * math.sqrt(2) / (2 * math.pi * GAIN * radius * 16) + 2.0 ** -17)


def magnitude_bound(iterations, radius):
    return GAIN * radius * math.atan(2.0 ** (1 - iterations)) ** 2 / 2 + GAIN * (iterations + 1) * math.sqrt(2) / 16 + 0.5


@pytest.mark.parametrize("in_w", [16, 18, 24])
def test_cordic_within_its_bounds(in_w):
    rng = np.random.default_rng(in_w)
    limit = 2 ** (in_w - 1) - 1
    worst = 0.0
    for _ in range(5000):
        radius = 10 ** rng.uniform(0, math.log10(limit))
        turn = rng.uniform(-math.pi, math.pi)
        x = int(np.clip(round(radius * math.cos(turn)), -limit - 1, limit))
        y = int(np.clip(round(radius * math.sin(turn)), -limit - 1, limit))
        if x == 0 and y == 0:
            continue
        angle, magnitude = common.cordic(x, y, in_w, 16)
        exact = math.hypot(x, y)
        error = (angle / 65536 - math.atan2(y, x) / (2 * math.pi) + 0.5) % 1 - 0.5
        worst = max(worst, abs(error) / angle_bound(16, exact))
        assert abs(error) <= angle_bound(16, exact)
        assert abs(magnitude - GAIN * exact) <= magnitude_bound(16, exact)
    print(f"IN_W {in_w}: worst angle error {worst:.2f} of the bound")


def test_cordic_special_angles():
    assert common.cordic_angle(-(1 << 20), 0, 24, 16) == -32768
    assert common.cordic_angle(0, 1 << 20, 24, 16) == 16384
    assert common.cordic_angle(1 << 20, 0, 24, 16) == 0
    with pytest.raises(ValueError):
        common.cordic(1 << 17, 0, 18, 16)


def test_sine_table_and_interpolation():
    table = common.sine_table()
    assert table[0] == 0 and table[128] == 16384 and len(table) == 129
    phase = np.arange(1 << 16)
    cos, sin = common.sincos(phase)
    turn = 2 * np.pi * phase / 65536
    assert np.max(np.abs(cos - 16384 * np.cos(turn))) <= 1.5
    assert np.max(np.abs(sin - 16384 * np.sin(turn))) <= 1.5
    assert np.max(np.abs(cos)) == 16384
    error = np.abs(cos + 1j * sin - 16384 * np.exp(1j * turn)) / 16384
    assert 20 * np.log10(np.sqrt(np.mean(error ** 2))) < -89
