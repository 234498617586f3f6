"""Floating-point receiver."""

import numpy as np

from ck_model import air, channel, float_rx


def test_awgn_evm_follows_snr():
    tables = air.make_tables()
    packet = air.transmit(tables, 16, lead=128, tail=128, seed="test/float")
    for snr in (20.0, 30.0, 40.0):
        capture = channel.receive(packet, snr_db=snr, offset_hz=2.5e6, seed="test/float")
        measured = float_rx.evm_db(float_rx.float_receive(capture, packet, tables), packet.data)
        print(f"awgn {snr:.0f} dB: EVM {measured:.2f} dB, ideal {float_rx.ideal_awgn_evm_db(snr):.2f} dB")
        assert abs(measured - float_rx.ideal_awgn_evm_db(snr)) < 0.3


def test_combining_gains_with_antennas():
    tables = air.make_tables()
    packet = air.transmit(tables, 16, lead=128, tail=128, seed="test/float")
    capture = channel.receive(packet, num_ant=4, snr_db=20.0, seed="test/float")
    measured = float_rx.evm_db(float_rx.float_receive(capture, packet, tables), packet.data)
    assert abs(measured - float_rx.ideal_awgn_evm_db(20.0, num_ant=4)) < 0.3


def test_multipath_and_offsets_are_removed():
    tables = air.make_tables()
    packet = air.transmit(tables, 8, cp=air.CP_LONG, modulation="64qam", lead=128, tail=128)
    capture = channel.receive(packet, num_ant=2, profile="indoor", snr_db=80.0,
                              offset_hz=-8.9e6, seed="test/float")
    measured = float_rx.evm_db(float_rx.float_receive(capture, packet, tables), packet.data)
    assert measured < -50


def test_sampling_offset_leaves_only_interference():
    tables = air.make_tables()
    packet = air.transmit(tables, 64, lead=128, tail=128)
    capture = channel.receive(packet, snr_db=90.0, ppm=40.0, seed="test/float")
    measured = float_rx.evm_db(float_rx.float_receive(capture, packet, tables), packet.data)
    k = np.arange(1, air.USED_HALF + 1)
    interference = 10 * np.log10(np.mean((np.pi * 40e-6 * k) ** 2 / 3))
    assert abs(measured - interference) < 1.0
