"""Fine timing model."""

import numpy as np

from ck_model import air, channel, timing


def clean_capture(packet, taps, snr_db=60.0, seed="test/timing"):
    profile = channel._finish(np.asarray(taps, complex))
    faded = channel.apply_profile(packet.samples, profile)
    rng = np.random.default_rng(5)
    noisy = channel.add_noise(faded, snr_db, packet.rms, rng)
    return channel.quantize(noisy)[None, :], profile


def test_correlation_is_exact():
    tables = air.make_tables()
    rng = np.random.default_rng(11)
    samples = rng.integers(-2048, 2048, 1600) + 1j * rng.integers(-2048, 2048, 1600)
    re, im = timing.correlate(samples, tables.long_coef, 100, 700)
    qr, qi = timing.quantize_input(samples)
    q = qr + 1j * qi
    c = air.coef_value(tables.long_coef[:, 0]) + 1j * air.coef_value(tables.long_coef[:, 1])
    exact = np.correlate(q[100:100 + 700 + 511], c, mode="valid")
    assert np.array_equal(re, np.floor((exact.real + 32) / 64))
    assert np.array_equal(im, np.floor((exact.imag + 32) / 64))
    assert np.max(np.abs(exact.real)) <= 98304 and np.max(np.abs(re)) <= 1536


def test_input_quantizer_range():
    re, im = timing.quantize_input(np.array([2047, 1007, 1008, -1040, -1041, -2048, 15, 16, -16, -17]) + 0j)
    assert list(re) == [31, 31, 31, -32, -32, -32, 0, 1, 0, -1]


def test_single_path_decision():
    tables = air.make_tables()
    packet = air.transmit(tables, 1, lead=600, tail=1400)
    samples, profile = clean_capture(packet, [0, 0, 0, 1.0])
    first = packet.ls1_body + 3
    fall = packet.ls1_start + 30
    settings = timing.TimingSettings(nc=32, backoff=16, search_offset=-32, search_len=256, tol=16)
    decision = timing.fine_timing(samples, tables.long_coef, fall, settings)
    print(f"theta1 {decision.theta1 - first}, theta2 {decision.theta2 - first - 576}, p1 {decision.p1 - first}")
    assert decision.ok and decision.reason == timing.REASON_OK
    assert decision.p1 == first
    assert first - 31 <= decision.theta1 <= first
    assert first - 31 <= decision.estimate <= first
    assert decision.start == decision.estimate - 16
    assert decision.estimate == (decision.theta1 + decision.theta2 - 576) // 2


def test_strongest_path_is_tracked():
    tables = air.make_tables()
    packet = air.transmit(tables, 1, lead=600, tail=1400)
    taps = np.zeros(41, complex)
    taps[0] = 0.3
    taps[40] = 1.0
    samples, _ = clean_capture(packet, taps)
    first = packet.ls1_body
    settings = timing.TimingSettings(nc=64, backoff=1, search_offset=-32, search_len=400, tol=8)
    decision = timing.fine_timing(samples, tables.long_coef, packet.ls1_start + 30, settings)
    assert decision.ok
    assert decision.p1 == first + 40
    assert first + 40 - 63 <= decision.theta1 <= first
    assert first - 64 + 40 <= decision.start <= first


def test_failures_have_their_reasons():
    tables = air.make_tables()
    settings = timing.TimingSettings()

    # Repeat LS1 without the sign flip
    packet = air.transmit(tables, 1, lead=600, tail=1400)
    period = packet.period
    same = packet.samples.copy()
    same[packet.ls1_start + period:packet.ls1_start + 2 * period] *= -1
    samples = channel.quantize(same)[None, :]
    decision = timing.fine_timing(samples, tables.long_coef, packet.ls1_start + 30, settings)
    assert decision.reason == timing.REASON_POLARITY and not decision.ok

    # Weaken LS2 to a quarter of its amplitude
    weak = packet.samples.copy()
    weak[packet.ls1_start + period:packet.ls1_start + 2 * period] *= 0.25
    samples = channel.quantize(weak)[None, :]
    decision = timing.fine_timing(samples, tables.long_coef, packet.ls1_start + 30, settings)
    assert decision.reason == timing.REASON_WEAK

    # Search nothing
    empty = timing.TimingSettings(search_len=0)
    samples = channel.quantize(packet.samples)[None, :]
    decision = timing.fine_timing(samples, tables.long_coef, packet.ls1_start + 30, empty)
    assert decision.reason == timing.REASON_NO_PATH and decision.theta1 == packet.ls1_start + 30 - 32

    # Open late
    decision = timing.fine_timing(samples, tables.long_coef, packet.ls1_start + 30, settings, late=True)
    assert decision.reason == timing.REASON_LATE


def test_window_start_before_the_origin_is_late():
    assert not timing.start_before_origin(200, 100)
    assert not timing.start_before_origin(201, 100)
    assert timing.start_before_origin(199, 100)
    assert timing.start_before_origin(0, 1)
    assert not timing.start_before_origin(0, (1 << 15) - 1)
    assert timing.start_before_origin((1 << 16) - 2, 0)
    assert not timing.start_before_origin((1 << 16) + 400, 200)

    # Fail the decision alone, never its positions
    tables = air.make_tables()
    settings = timing.TimingSettings()
    packet = air.transmit(tables, 1, lead=600, tail=1400)
    samples = channel.quantize(packet.samples)[None, :]
    fall = packet.ls1_start + 30
    free = timing.fine_timing(samples, tables.long_coef, fall, settings)
    assert free.ok
    at = timing.fine_timing(samples, tables.long_coef, fall, settings, origin=free.start >> 1)
    after = timing.fine_timing(samples, tables.long_coef, fall, settings, origin=(free.start >> 1) + 1)
    print(f"window start {free.start}, origin pair at {free.start >> 1} passes, one later fails")
    assert at.ok and at.reason == timing.REASON_OK
    assert not after.ok and after.reason == timing.REASON_LATE
    assert (after.start, after.estimate, after.theta1, after.theta2, after.p1) == (
        free.start, free.estimate, free.theta1, free.theta2, free.p1)


def test_antennas_add_their_energy():
    tables = air.make_tables()
    packet = air.transmit(tables, 1, lead=600, tail=1400)
    one, _ = clean_capture(packet, [1.0])
    two = np.vstack([one, one])
    settings = timing.TimingSettings()
    single = timing.fine_timing(one, tables.long_coef, packet.ls1_start + 30, settings)
    double = timing.fine_timing(two, tables.long_coef, packet.ls1_start + 30, settings)
    assert double.lambda1 == 2 * single.lambda1
    assert double.theta1 == single.theta1 and double.p1 == single.p1


def scan_in_pairs(energy):
    """Running maximum over position pairs, moving to every position near it, as a pipelined unit could."""
    best = None
    chosen = None
    for j in range(0, len(energy), 2):
        pair = [int(value) for value in energy[j:j + 2]]
        best = max([best] + pair) if best is not None else max(pair)
        for e, value in enumerate(pair):
            if value + value // 64 >= best:
                chosen = j + e
    return chosen


def test_last_position_near_the_maximum():
    largest = 64 * 18_874_368
    cases = [
        ([5, 9, 9, 9, 3], 3),
        ([63, 64, 63, 1], 1),
        ([128, 127, 1], 1),
        ([6400, 6300, 6301], 0),
        ([6400, 6301, 6302], 2),
        ([0, 0, 0, 0], 3),
        ([7], 0),
        ([largest, largest - largest // 65, 0], 1),
        ([largest, largest - largest // 65 - 1, 0], 0),
    ]
    for energy, want in cases:
        seen = timing.last_near_maximum(np.array(energy, dtype=np.int64))
        print(f"S {energy}: position {seen}, expected {want}")
        assert seen == want


def test_scan_in_position_order_ends_on_the_same_position():
    rng = np.random.default_rng(23)
    for trial in range(400):
        length = int(rng.integers(1, 40))
        base = int(rng.integers(0, 5000))
        energy = base + rng.integers(-base // 40 - 1, base // 40 + 2, length)
        energy = np.maximum(energy, 0)
        assert timing.last_near_maximum(energy) == scan_in_pairs(energy), f"trial {trial}: {list(energy)}"


def test_weak_first_path_sets_theta1():
    tables = air.make_tables()
    packet = air.transmit(tables, 1, lead=600, tail=1400)
    taps = np.zeros(41, complex)
    taps[0] = 0.4
    taps[25] = 1.0
    taps[40] = 0.5
    samples, _ = clean_capture(packet, taps)
    first = packet.ls1_body
    settings = timing.TimingSettings(nc=56, backoff=8, search_offset=-32, search_len=480, tol=16)
    fall = packet.ls1_start + 30
    decision = timing.fine_timing(samples, tables.long_coef, fall, settings)

    # Expect the last position near the largest S, taken from the model's own metrics
    theta_s = fall - 32
    rounded = [timing.correlate(row, tables.long_coef, theta_s, 480 + 576 + 16 + 56) for row in samples]
    energy = timing.energy_metric(timing.path_metric(rounded), 56)
    near = [t for t in range(480) if energy[t] + energy[t] // 64 >= energy[:480].max()]
    print(f"theta1 {decision.theta1 - first}, earliest maximum {int(np.argmax(energy[:480])) + theta_s - first}, "
          f"p1 {decision.p1 - first}, start {decision.start - first}")
    assert decision.ok and decision.theta1 == theta_s + near[-1]
    assert abs(decision.theta1 - first) <= 2
    assert decision.p1 == first + 25
    assert decision.start == decision.theta1 + ((decision.theta2 - decision.theta1 - 576) >> 1) - 8


def test_energy_window_of_one_takes_the_last_path_near_the_maximum():
    tables = air.make_tables()
    packet = air.transmit(tables, 1, lead=600, tail=1400)
    taps = np.zeros(41, complex)
    taps[0] = 1.0
    taps[40] = 1.01
    samples, _ = clean_capture(packet, taps)
    first = packet.ls1_body
    settings = timing.TimingSettings(nc=1, backoff=0, search_offset=-32, search_len=400, tol=4)
    decision = timing.fine_timing(samples, tables.long_coef, packet.ls1_start + 30, settings)
    theta_s = packet.ls1_start - 2
    rounded = [timing.correlate(row, tables.long_coef, theta_s, 400) for row in samples]
    lam = timing.path_metric(rounded)
    top = lam.max()
    print(f"lambda at the paths {lam[first - theta_s]} and {lam[first + 40 - theta_s]}, largest {top}")
    assert lam[first - theta_s] + lam[first - theta_s] // 64 >= top
    assert lam[first + 40 - theta_s] + lam[first + 40 - theta_s] // 64 >= top
    assert decision.theta1 == first + 40
    assert decision.p1 == first


def test_empty_ls2_energy_takes_the_last_position():
    tables = air.make_tables()
    packet = air.transmit(tables, 1, lead=600, tail=1400)
    settings = timing.TimingSettings(nc=8, backoff=4, search_offset=-32, search_len=256, tol=8)
    silent = packet.samples.copy()
    silent[packet.ls1_start + 256:] = 0
    samples = channel.quantize(silent)[None, :]
    decision = timing.fine_timing(samples, tables.long_coef, packet.ls1_start + 30, settings)
    print(f"theta1 {decision.theta1}, theta2 {decision.theta2}, reason {decision.reason}")
    assert decision.reason == timing.REASON_NO_PATH
    assert decision.theta2 == decision.theta1 + 576 + 8
    assert decision.estimate == decision.theta1 + 4
