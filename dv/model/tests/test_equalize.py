"""Equalizer model."""

import numpy as np

from ck_model import air, equalize
from ck_model.equalize import EqualizeSettings


def test_reciprocal_over_every_mantissa():
    m = np.arange(1 << 17, 1 << 18)
    exact = 2.0 ** 34 / m
    error = np.abs(equalize.reciprocal(m) / exact - 1)
    print(f"worst relative error {error.max():.3g}")
    assert error.max() < 2.0 ** -15
    assert equalize.reciprocal_seed_table()[0] == 508 and equalize.reciprocal_seed_table()[63] == 257


def random_symbol(antennas, rng, scale=3000.0):
    h = (rng.standard_normal((antennas, 512)) + 1j * rng.standard_normal((antennas, 512))) * scale
    x = (rng.choice([-1, 1], 512) + 1j * rng.choice([-1, 1], 512))
    y = h * x * np.sqrt(2) / 2 + (rng.standard_normal((antennas, 512)) + 1j * rng.standard_normal((antennas, 512))) * 30
    return np.round(y), np.round(h)


def float_equalize(y, h, k, settings, phase, slope):
    n = np.mod(k, 512)
    num = np.sum(y[:, n] * np.conj(h[:, n]), axis=0)
    den = np.sum(np.abs(h[:, n]) ** 2, axis=0)
    psi = (phase / 65536 + slope * k / 2 ** 24)
    return num / den * np.exp(-2j * np.pi * psi) * settings.out_scale * 128


def test_combining_against_float():
    tables = air.make_tables()
    rng = np.random.default_rng(17)
    for antennas, phase, slope in ((1, 0, 0), (4, 12000, -37), (2, 65000, 250)):
        y, h = random_symbol(antennas, rng)
        settings = EqualizeSettings(out_scale=45, weight_scale=16, ant_mask=(1 << antennas) - 1)
        out = equalize.equalize(y.real, y.imag, h.real, h.imag, tables.pilot_mask, settings, phase, slope)
        expected = float_equalize(y, h, out.bins, settings, phase, slope)
        expected = np.clip(expected.real, -32768, 32767) + 1j * np.clip(expected.imag, -32768, 32767)
        error = np.abs(out.values - expected)
        limit = 3 + 2.0 ** -11 * np.abs(expected)
        print(f"{antennas} antennas: worst error {error.max():.2f} LSB")
        assert np.all(error <= limit)


def test_weight_and_masking():
    tables = air.make_tables()
    rng = np.random.default_rng(19)
    y, h = random_symbol(4, rng)
    settings = EqualizeSettings(out_scale=45, weight_scale=200, ant_mask=0b0101)
    out = equalize.equalize(y.real, y.imag, h.real, h.imag, tables.pilot_mask, settings, exponent=5)
    only = equalize.equalize(y[[0, 2]].real, y[[0, 2]].imag, h[[0, 2]].real, h[[0, 2]].imag,
                             tables.pilot_mask, EqualizeSettings(45, 200, 0b11), exponent=5)
    assert np.array_equal(out.values, only.values)
    n = np.mod(out.bins, 512)
    power = np.sum(np.floor(np.abs(h[[0, 2]][:, n]) ** 2 / 8), axis=0)
    expected = np.minimum(255, np.floor(power * 2.0 ** 10 * 200 / 2 ** 24))
    assert np.all(np.abs(out.weight - expected) <= 1)


def test_dead_bins_give_zero():
    tables = air.make_tables()
    y = np.full((1, 512), 1000 + 0j)
    h = np.zeros((1, 512), complex)
    out = equalize.equalize(y.real, y.imag, h.real, h.imag, tables.pilot_mask, EqualizeSettings())
    assert not out.i.any() and not out.q.any() and not out.weight.any()


def test_beat_packing():
    tables = air.make_tables()
    bins = equalize.data_bins(tables.pilot_mask)
    assert len(bins) == 384 and np.all(np.diff(bins) > 0)
    assert np.array_equal(bins, tables.data_bins)
    symbol = equalize.EqualizedSymbol(bins=bins, i=np.arange(384), q=-np.arange(384), weight=np.arange(384) % 256)
    beats = equalize.beats(symbol, True, True)
    assert len(beats) == 192
    assert beats[0]["lanes"] == [(0, 0, 0), (1, -1, 1)]
    assert beats[0]["pkt_first"] and not beats[1]["pkt_first"]
    assert beats[-1]["last"] and beats[-1]["pkt_last"] and not beats[-2]["last"]
