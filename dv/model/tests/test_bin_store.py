"""Bin store model."""

import numpy as np

from ck_model import air, bin_store


def test_pairs_fall_in_different_banks():
    k = np.arange(256)
    assert np.all(bin_store.bank(k) != bin_store.bank(k + 256))
    m = np.arange(256)
    assert np.all(bin_store.bank(2 * m) != bin_store.bank(2 * m + 1))
    n = np.arange(512)
    places = set(zip(bin_store.bank(n).tolist(), bin_store.address(n).tolist()))
    assert len(places) == 512


def test_pilots_leave_in_write_order():
    tables = air.make_tables()
    order = bin_store.pilot_order(tables.pilot_mask, tables.pilot_bins)
    assert sorted(order) == list(range(16))
    natural = [int(b) % 512 for b in tables.pilot_bins]
    expected = []
    for j in range(256):
        k = int(format(j, "08b")[::-1], 2)
        expected += [natural.index(n) for n in (k, k + 256) if n in natural]
    assert order == expected
