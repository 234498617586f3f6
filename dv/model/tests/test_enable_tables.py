"""Table sets per enabled stretch."""

import dataclasses

import numpy as np

from ck_model import air, channel, enable, measure, rx

LEAD = 300
DATA = 4


def reset_config():
    args = measure.parser("enable tables", 1).parse_args([])
    return measure.config_from(args, num_data=DATA)


def moved_pilot(tables, entry, shift):
    bins = np.array(tables.pilot_bins)
    bins[entry] += shift
    mask = np.zeros(air.FFT_N, bool)
    mask[air.natural_index(bins)] = True
    data = np.array([b for b in air.USED_BINS if b not in set(bins.tolist())])
    return dataclasses.replace(tables, pilot_bins=bins, pilot_mask=mask, data_bins=data)


def packet(tables, seed, lead=LEAD, tail=600):
    sent = air.transmit(tables, DATA, lead=lead, tail=tail, seed=seed)
    samples = channel.receive(sent, profile="awgn", snr_db=30.0, offset_hz=1e6, seed=seed).samples
    return samples[:, :samples.shape[1] // 2 * 2]


def two_packets(first_tables, second_tables, w, enable_at):
    first = packet(first_tables, "test/enable-tables/first")
    second = packet(second_tables, "test/enable-tables/second", lead=0)
    start = max(enable_at, first.shape[1] // 2) + 100
    silent = np.zeros((1, 2 * start - first.shape[1]), complex)
    return np.concatenate([first, silent, second], axis=1)


def low(first, last):
    return {cycle: False for cycle in range(first, last + 1)}


def beats(result):
    return [beat for _, beat in result.stream]


def test_one_set_in_a_list_is_the_set():
    tables = air.make_tables()
    config = reset_config()
    samples = packet(tables, "test/enable-tables/one")
    plain = rx.receive(samples, tables, config)
    listed = rx.receive(samples, [tables], config)
    assert beats(plain) == beats(listed) and plain.events == listed.events
    w = plain.stream[100][0]
    pattern = low(w + 1, w + 3)
    assert beats(rx.receive(samples, tables, config, enable=pattern)) == beats(
        rx.receive(samples, [tables], config, enable=pattern))


def test_later_set_takes_over_at_the_resume():
    tables = air.make_tables()
    moved = moved_pilot(tables, 9, 1)
    config = reset_config()
    alone = rx.receive(packet(tables, "test/enable-tables/first"), tables, config)
    w = alone.stream[192 + 96][0]
    enable_at = w + enable.DRAIN_CYCLES + 4
    samples = two_packets(tables, moved, w, enable_at)
    pattern = low(w + 1, enable_at)

    both = rx.receive_packets(samples, [tables, moved], [config], enable=pattern)
    old = rx.receive_packets(samples, [tables], [config], enable=pattern)
    new = rx.receive_packets(samples, [moved], [config], enable=pattern)
    assert len(both.packets) == 2 and len(both.packets[1].windows) == DATA + 2
    print(f"disable at {w}, enable at {enable_at}: {len(both.stream)} beats, strobes {both.strobes}")

    # The first stretch runs on the first set, the second on the later set
    cut = len(both.stream) - DATA * 192
    assert cut == 2 * 192
    assert beats(both)[:cut] == beats(old)[:cut] != beats(new)[:cut]
    assert beats(both)[cut:] == beats(new)[cut:] != beats(old)[cut:]
    assert both.events == old.events == new.events and both.strobes == old.strobes

    # The moved pilot takes bin 38 out of the data and gives bin 37 back to it
    assert 37 in moved.data_bins and 38 not in moved.data_bins
    assert both.packets[1].symbols[0].bins.tolist() == moved.data_bins.tolist()


def test_list_without_a_disable_uses_its_first_set():
    tables = air.make_tables()
    moved = moved_pilot(tables, 9, 1)
    config = reset_config()
    samples = packet(tables, "test/enable-tables/plain")
    assert beats(rx.receive(samples, [tables, moved], config)) == beats(rx.receive(samples, tables, config))
