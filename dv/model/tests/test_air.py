"""Air interface tables and transmitter."""

import numpy as np

from ck_model import air


def test_long_sequence_is_qpsk_on_used_bins():
    tables = air.make_tables()
    spectrum = np.fft.fft(tables.long) / np.sqrt(air.FFT_N)
    used = air.natural_index(air.USED_BINS)
    unused = np.setdiff1d(np.arange(air.FFT_N), used)
    scale = np.sqrt(air.FFT_N / len(used))
    assert np.allclose(spectrum[used] / scale, air.qpsk_value(tables.long_qpsk[used]))
    assert np.allclose(spectrum[unused], 0, atol=1e-9)


def test_short_sequence_uses_every_eighth_bin():
    tables = air.make_tables()
    packet = air.transmit(tables, 1)
    short = packet.samples[:air.SHORT_LEN * air.SHORT_REPEATS]
    spectrum = np.fft.fft(short[:air.FFT_N])
    active = np.flatnonzero(np.abs(spectrum) > 1e-6 * np.max(np.abs(spectrum)))
    signed = np.where(active < 256, active, active - 512)
    assert np.all(signed % 8 == 0)
    assert np.all(np.abs(signed) <= air.USED_HALF)
    assert 0 not in signed
    assert len(active) == 50


def test_pilots_spread_and_off_dc():
    tables = air.make_tables()
    assert len(set(tables.pilot_bins.tolist())) == air.NUM_PILOTS
    assert 0 not in tables.pilot_bins
    assert np.all(np.abs(tables.pilot_bins) <= air.USED_HALF)
    assert np.max(np.diff(np.sort(tables.pilot_bins))) <= 25
    assert np.count_nonzero(tables.pilot_mask) == air.NUM_PILOTS
    assert len(tables.data_bins) == air.NUM_DATA_BINS


def test_coefficient_codes_follow_the_threshold():
    tables = air.make_tables()
    parts = np.stack([tables.long.real, tables.long.imag], axis=-1)
    values = air.coef_value(tables.long_coef)
    threshold = np.sqrt(np.mean(parts ** 2))
    assert np.all(np.sign(values) == np.where(parts < 0, -1, 1))
    assert np.all((np.abs(values) == 3) == (np.abs(parts) >= threshold))
    assert set(np.unique(values).tolist()) == {-3, -1, 1, 3}


def test_qpsk_code_round_trip():
    codes = np.arange(4)
    assert np.array_equal(air.qpsk_code(air.qpsk_value(codes)), codes)
    assert air.qpsk_value(1).real < 0 and air.qpsk_value(1).imag > 0
    assert air.qpsk_value(2).real > 0 and air.qpsk_value(2).imag < 0


def test_ls2_is_negated_ls1():
    tables = air.make_tables()
    for cp in (air.CP_SHORT, air.CP_LONG):
        packet = air.transmit(tables, 2, cp=cp, lead=100)
        period = packet.period
        ls1 = packet.samples[packet.ls1_start:packet.ls1_start + period]
        ls2 = packet.samples[packet.ls1_start + period:packet.ls1_start + 2 * period]
        assert np.array_equal(ls2, -ls1)
        assert np.allclose(ls1[:cp], ls1[-cp:])
        assert np.allclose(ls1[cp:], tables.long * packet.rms)


def test_data_symbols_carry_data_and_pilots():
    tables = air.make_tables()
    for modulation in ("qpsk", "16qam", "64qam"):
        packet = air.transmit(tables, 3, modulation=modulation)
        scale = packet.rms * air.FFT_N / np.sqrt(len(air.USED_BINS))
        for index in range(3):
            body = packet.samples[packet.data_body(index):packet.data_body(index) + air.FFT_N]
            spectrum = np.fft.fft(body) / scale
            assert np.allclose(spectrum[air.natural_index(tables.data_bins)], packet.data[index])
            assert np.allclose(spectrum[air.natural_index(tables.pilot_bins)], tables.pilot_values)
        assert abs(np.mean(np.abs(packet.data) ** 2) - 1) < 0.1


def test_sections_share_the_stated_rms():
    tables = air.make_tables()
    packet = air.transmit(tables, 16)
    short = packet.samples[:packet.ls1_start]
    data = packet.samples[packet.data_body(0) - packet.cp:packet.end]
    for section in (short, tables.long * packet.rms, data):
        rms = np.sqrt(np.mean(np.abs(section) ** 2))
        assert abs(rms / air.DEFAULT_RMS - 1) < 0.05
