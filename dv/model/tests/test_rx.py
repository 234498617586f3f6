"""Transaction-level receiver."""

import numpy as np

from ck_model import air, channel, float_rx, rx


def settings(num_data):
    config = rx.RxConfig(num_data=num_data)
    config.timing.nc = 48
    config.timing.backoff = 8
    config.timing.search_len = 576 - 48 - 32
    return config


def scaled(packet_result, config):
    values = np.array([symbol.values for symbol in packet_result.symbols])
    return values / (config.eq.out_scale * 128 * np.sqrt(2))


def test_single_packet_end_to_end():
    tables = air.make_tables()
    config = settings(6)
    packet = air.transmit(tables, 6, modulation="16qam", lead=700, tail=1500, seed="test/rx")
    capture = channel.receive(packet, profile="short", snr_db=30.0, offset_hz=2e6, seed="test/rx")
    result = rx.receive(capture.samples, tables, config)
    assert len(result.packets) == 1
    received = result.packets[0]
    assert received.decision.ok
    assert len(result.beats) == 192 * 6
    assert result.beats[0]["pkt_first"] and result.beats[-1]["pkt_last"]
    assert sum(beat["last"] for beat in result.beats) == 6
    assert [beat for _, beat in result.stream] == result.beats
    cycles = [beat["cycle"] for beat in result.beats]
    assert np.all(np.diff(cycles) > 0)
    assert [window.kind for window in received.windows[:3]] == ["ls1", "ls2", "data"]
    spacing = np.diff([window.issue for window in received.windows])
    assert np.all(spacing >= 288)
    fixed = float_rx.evm_db(scaled(received, config), packet.data)
    ideal = float_rx.evm_db(float_rx.float_receive(capture, packet, tables), packet.data)
    print(f"EVM fixed {fixed:.2f} dB, float {ideal:.2f} dB")
    assert fixed < ideal + 2.0


def test_back_to_back_packets():
    tables = air.make_tables()
    config = settings(3)
    first = air.transmit(tables, 3, lead=700, tail=300, seed="test/rx", packet=1)
    second = air.transmit(tables, 3, lead=0, tail=1500, seed="test/rx", packet=2)
    samples = np.concatenate([first.samples, second.samples])
    stream = channel.quantize(channel.add_noise(samples, 30.0, first.rms, np.random.default_rng(41)))
    result = rx.receive(stream[None, :], tables, config)
    assert len(result.packets) == 2
    assert all(packet.decision.ok for packet in result.packets)
    assert len(result.beats) == 2 * 3 * 192
    assert result.packets[1].trigger > len(first.samples)


def test_masked_antenna_changes_nothing():
    tables = air.make_tables()
    config = settings(2)
    config.ant_mask = 0b01
    packet = air.transmit(tables, 2, lead=700, tail=1500, seed="test/rx")
    capture = channel.receive(packet, num_ant=2, snr_db=30.0, seed="test/rx")
    both = rx.receive(capture.samples, tables, config)
    noisy = capture.samples.copy()
    noisy[1] = 1000
    masked = rx.receive(noisy, tables, config)
    assert [b["lanes"] for b in both.beats] == [b["lanes"] for b in masked.beats]


def test_saturated_converter_is_counted():
    tables = air.make_tables()
    config = settings(2)
    packet = air.transmit(tables, 2, lead=700, tail=1500, seed="test/rx")
    hot = channel.receive(packet, num_ant=2, snr_db=30.0, gain=6.0, seed="test/rx")
    result = rx.receive(hot.samples, tables, config)
    row = hot.samples[0]
    full = (np.abs(row.real + 0.5) >= 2047.5) | (np.abs(row.imag + 0.5) >= 2047.5)
    expected = int(full[:len(full) // 2 * 2].reshape(-1, 2).any(axis=1).sum())
    assert result.saturated[0] == expected > 0
    config.ant_mask = 0b01
    assert rx.receive(hot.samples, tables, config).saturated[1] == 0


def test_dead_antenna_in_four():
    tables = air.make_tables()
    config = settings(4)
    packet = air.transmit(tables, 4, lead=700, tail=1500, seed="test/rx")
    for mode in ("zero", "noise"):
        capture = channel.receive(packet, num_ant=4, profile="short", snr_db=20.0, dead=[2],
                                  dead_mode=mode, seed="test/rx")
        result = rx.receive(capture.samples, tables, config)
        assert len(result.packets) == 1 and result.packets[0].decision.ok
        fixed = float_rx.evm_db(scaled(result.packets[0], config), packet.data)
        ideal = float_rx.evm_db(float_rx.float_receive(capture, packet, tables), packet.data)
        print(f"dead antenna ({mode}): EVM fixed {fixed:.2f} dB, float {ideal:.2f} dB")
        assert fixed < ideal + 1.5
