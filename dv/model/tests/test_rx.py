"""Transaction-level receiver."""

import numpy as np

from ck_model import air, channel, common, detect, float_rx, rx, timing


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


def test_mask_switches_at_the_rearm():
    tables = air.make_tables()
    first, second = settings(2), settings(3)
    second.ant_mask = 0b0110
    captures = []
    for number, config in ((1, first), (2, second)):
        sent = air.transmit(tables, config.num_data, modulation="16qam", seed="test/rx/mask", packet=number,
                            lead=300 if number == 1 else 0, tail=0 if number == 1 else 300)
        captures.append(channel.receive(sent, num_ant=4, profile="indoor", snr_db=25.0, offset_hz=1.5e6,
                                        seed="test/rx/mask", index=number, dead=[0] if number == 2 else []).samples)
    captures[1][3] = 300 - 200j
    samples = np.concatenate(captures, axis=1)
    result = rx.receive_packets(samples, tables, [first, second])
    assert len(result.packets) == 2 and all(p.decision.ok for p in result.packets)

    # Search with the first mask up to the second pair after the resume pair
    resume = result.packets[0].rearm - rx.INPUT_LATENCY
    search = 2 * resume
    switch = 2 * (resume + rx.MASK_SWITCH_PAIRS)
    triggers = {}
    for name, segments in (("switched", [(0, first.ant_mask), (switch, second.ant_mask)]),
                           ("whole", [(0, second.ant_mask)])):
        masked, metrics = rx.prepare(samples, tables, second, segments)
        found = detect.detect(masked, tables.short_coef, second.detect, start=search,
                              angle_of=lambda x, y: common.cordic_angle(x, y, 20, 16), met=metrics)
        triggers[name] = found.acquisition.trigger
    print(f"second trigger {result.packets[1].trigger}, mask switch at sample {switch}, detector alone {triggers}")
    assert triggers["whole"] != triggers["switched"]
    assert result.packets[1].trigger == triggers["switched"]


def single_capture(num_data, cp=64, tail=1500, seed="test/rx/end"):
    tables = air.make_tables()
    packet = air.transmit(tables, num_data, cp=cp, lead=700, tail=tail, seed=seed)
    capture = channel.receive(packet, profile="short", snr_db=30.0, offset_hz=1e6, seed=seed)
    return tables, capture.samples


def test_packet_ends_after_the_last_data_body():
    tables, samples = single_capture(3)
    config = settings(3)
    result = rx.receive(samples, tables, config)
    packet = result.packets[0]
    slips = rx.packet_slip_total(packet)
    expected = packet.decision.start + config.timing.backoff + 512 + 4 * 576 + slips
    print(f"LS1 window at {packet.decision.start}, packet end {packet.end}, {slips} slips")
    assert packet.end == expected
    assert ("pkt_end", expected) in result.events
    last = packet.windows[-1]
    assert last.last and last.start + 511 == expected - 1 - config.timing.backoff
    assert packet.rearm == rx.smp_cycle(expected - 1) + 2


def test_no_packet_end_beyond_the_capture():
    tables, samples = single_capture(3)
    config = settings(3)
    end = rx.receive(samples, tables, config).packets[0].end

    # Cut the capture one sample before the last one the packet needs
    short = rx.receive(samples[:, :end - 1], tables, config)
    print(f"packet end {end}, events of the cut capture {short.events}")
    assert not [event for event in short.events if event[0] == "pkt_end"]
    assert len(short.beats) == 3 * 192
    exact = rx.receive(samples[:, :end], tables, config)
    assert ("pkt_end", end) in exact.events


def test_late_decision_rearms_one_bound_per_cycle():
    tables, samples = single_capture(0, tail=2000)
    config = settings(0)
    packet = rx.receive(samples, tables, config).packets[0]
    decision_cycle = packet.windows[0].issue - 2
    print(f"decision in cycle {decision_cycle}, end sample {packet.end} in cycle {rx.smp_cycle(packet.end - 1)}, "
          f"rearm in cycle {packet.rearm}")
    assert packet.rearm == max(rx.smp_cycle(packet.end - 1) + 2, decision_cycle + 3)


def test_late_trigger_fails_sync():
    tables, samples = single_capture(1, tail=3000)
    outcomes = {}
    for hold in (32, 400):
        config = settings(1)
        config.detect.plateau_hold = hold
        result = rx.receive(samples, tables, config)
        packet = result.packets[0]
        origin = rx.acquisition_origin(packet.trigger + config.detect.acc_len)
        theta_s = packet.fall + config.timing.search_offset
        print(f"plateau hold {hold}: trigger {packet.trigger}, origin pair {origin}, "
              f"window start {packet.decision.start}, reason {packet.decision.reason}")
        assert not rx.opening_late(packet.fall, hold, theta_s)
        outcomes[hold] = (packet.decision.reason, packet.decision.start >> 1 < origin, result.events[-1][0])

    # Fail the late trigger with LATE and re-arm after the decision
    assert outcomes[32] == (timing.REASON_OK, False, "pkt_end")
    assert outcomes[400] == (timing.REASON_LATE, True, "sync_fail")


def phase_by_sample(count, origins):
    """Phase of every sample by phi(n) = phi(n-1) + inc(n), restarting at phi(2o) = acq_incr at each origin."""
    starts = {first: (incr, dict(changes)) for first, incr, changes in origins}
    phase = np.zeros(count, np.int64)
    phi = inc = 0
    steps = {}
    for n in range(count):
        if n in starts:
            inc, steps = starts[n]
            phi = 0
        inc = (inc - steps.get(n, 0)) % (1 << 32)
        phi = (phi + inc) % (1 << 32)
        phase[n] = phi
    return phase


def test_fine_timing_sees_the_previous_rotation_ahead_of_the_origin():
    tables = air.make_tables()
    config = settings(1)
    config.ant_mask = 1
    config.detect.plateau_frac = 4
    config.detect.plateau_hold = 3
    config.detect.acc_len = 1
    config.detect.confirm_frac = 20
    hold = config.detect.plateau_hold
    rms = air.DEFAULT_RMS * 10 ** (-10 / 20)
    rng = np.random.default_rng(2)
    noise = channel.quantize(rms / np.sqrt(2) * (rng.standard_normal(12000) + 1j * rng.standard_normal(12000)))
    samples = np.concatenate([noise, np.zeros(2048)])[None, :]
    result = rx.receive(samples, tables, config)

    # Place every acquisition's origin, with the corrections that landed in its packet
    acquisitions = [sample for kind, sample in result.events if kind == "acq_valid"]
    assert len(acquisitions) == len(result.packets), "an acquisition timed out without a packet record"
    origins = [(2 * rx.acquisition_origin(p.trigger + 1), p.incr, tuple(p.changes)) for p in result.packets]
    print(f"{len(result.packets)} acquisitions, origins {[first for first, _, _ in origins]}")

    # Decide each fine timing again on samples turned sample by sample
    phase = phase_by_sample(samples.shape[1], origins)
    turned = samples.astype(complex).copy()
    first = origins[0][0]
    turned[0, first:] = rx.derotate.rotate(samples[0, first:], phase[first:])
    changed = 0
    for packet in result.packets:
        origin = rx.acquisition_origin(packet.trigger + 1)
        theta_s = packet.fall + config.timing.search_offset
        late = rx.opening_late(packet.fall, hold, theta_s)
        want = timing.fine_timing(turned, tables.long_coef, packet.fall, config.timing, late=late, origin=origin)
        assert packet.decision == want, f"trigger {packet.trigger}: decision {packet.decision}, expected {want}"

        # Count the decisions that phase zero ahead of the origin would change
        alone, _ = rx.derotate.derotate(samples, 2 * origin, packet.incr)
        if timing.fine_timing(alone, tables.long_coef, packet.fall, config.timing, late=late, origin=origin) != want:
            changed += 1
    print(f"{changed} of {len(result.packets)} decisions depend on the rotation ahead of the origin")
    assert changed, "no decision reads samples ahead of its origin"


def test_window_spacing_follows_the_previous_packet_period():
    tables, samples = single_capture(1)
    config = settings(1)
    masked, metrics = rx.prepare(samples, tables, config)
    _, packet, first, decision_cycle = rx.acquire(masked, tables, config, metrics)
    norm = rx.normalizer(tables.pilot_bins)
    issues = {}
    for previous_period in (576, 640):
        record = rx.PacketResult(trigger=packet.trigger, fall=packet.fall, angle=packet.angle, incr=packet.incr,
                                 decision=packet.decision)
        framer = rx.FramerState(last_issue=decision_cycle, last_period=previous_period)
        rx._run_packet(masked, tables, config, norm, record, first, decision_cycle, framer)
        issues[previous_period] = record.windows[0].issue
    print(f"decision in cycle {decision_cycle}, LS1 issued in {issues}")
    assert issues == {576: decision_cycle + 288, 640: decision_cycle + 320}


def test_one_configuration_per_packet():
    tables = air.make_tables()
    long_cp = settings(3)
    long_cp.cp_long = 1
    long_cp.timing.search_len = 640 - 48 - 32
    short_cp = settings(2)
    first = air.transmit(tables, 3, cp=128, lead=700, tail=300, seed="test/rx/configs", packet=1)
    second = air.transmit(tables, 2, cp=64, lead=0, tail=1500, seed="test/rx/configs", packet=2)
    samples = np.concatenate([first.samples, second.samples])
    stream = channel.quantize(channel.add_noise(samples, 30.0, first.rms, np.random.default_rng(43)))
    result = rx.receive_packets(stream[None, :], tables, [long_cp, short_cp])
    print(f"packets {[len(p.symbols) for p in result.packets]}, events {result.events}")
    assert result.configs == [long_cp, short_cp]
    assert [len(p.symbols) for p in result.packets] == [3, 2]
    assert len(result.beats) == 5 * 192
    starts = [np.diff([w.start for w in p.windows]) for p in result.packets]
    assert set(starts[0]) <= {639, 640, 641} and set(starts[1]) <= {575, 576, 577}
    issues = [w.issue for p in result.packets for w in p.windows]
    assert np.all(np.diff(issues) >= 288)
    assert [len(p.windows) for p in result.packets] == [5, 4]

    # A single configuration gives what receive gives
    alone = rx.receive(stream[None, :], tables, short_cp)
    again = rx.receive_packets(stream[None, :], tables, [short_cp])
    assert [b["lanes"] for b in alone.beats] == [b["lanes"] for b in again.beats]


def test_stream_under_stall_and_disable():
    tables, samples = single_capture(6, seed="test/rx/stream")
    config = settings(6)
    clean = rx.receive(samples, tables, config)
    beats = clean.beats
    assert [beat for _, beat in clean.stream] == beats and not clean.drops

    # Stall for 1,200 cycles from the first beat
    begin = beats[0]["cycle"]
    ready = np.ones(begin + 3000, int)
    ready[begin:begin + 1200] = 0
    stalled = rx.receive(samples, tables, config, ready=ready)
    delivered = [beat for _, beat in stalled.stream]
    print(f"stall: {len(delivered)} beats, drops in cycles {stalled.drops}")
    assert len(stalled.drops) == 1 and len(delivered) % 192 == 0 and 0 < len(delivered) < len(beats)
    assert [beat["early_end"] for beat in delivered] == [False] * (len(delivered) - 1) + [True]
    assert all(cycle >= begin + 1200 for cycle, _ in stalled.stream)

    # Clear enable while the second symbol's last beat waits, then after it is presented
    second_last = beats[2 * 192 - 1]["cycle"]
    for delay, marked in ((150, True), (250, False)):
        enable = {cycle: False for cycle in range(second_last + delay, second_last + 3000)}
        cut = rx.receive(samples, tables, config, enable=enable)
        delivered = [beat for _, beat in cut.stream]
        print(f"disable {delay} cycles after the second symbol: {len(delivered)} beats, "
              f"early end lost in cycles {cut.early_end_lost}")
        assert len(delivered) == 2 * 192
        assert [beat["early_end"] for beat in delivered] == [False] * 383 + [marked]
        assert cut.early_end_lost == ([] if marked else [second_last + delay + 1])


def test_corrections_keep_the_loop_bounded():
    tables = air.make_tables()
    config = settings(24)
    packet = air.transmit(tables, 24, modulation="16qam", lead=700, tail=1500, seed="test/rx/loop")
    capture = channel.receive(packet, profile="awgn", snr_db=30.0, offset_hz=3.1e6, seed="test/rx/loop")
    received = rx.receive(capture.samples, tables, config).packets[0]
    phases = np.array([track.phase for track in received.tracks])
    wrapped = (phases + 32768) % 65536 - 32768
    corrections = [track.correction for track in received.tracks if track.correction is not None]
    print(f"estimator delta {received.estimate.delta}, tracker corrections {corrections}, "
          f"common phase from {wrapped.min()} to {wrapped.max()} in 2^-16 turn")
    assert all(track.applied for track in received.tracks)
    assert np.abs(wrapped[4:]).max() < 2048

    # Compare the increment left after every correction with the true offset
    final = received.incr - received.estimate.delta - sum(corrections)
    left = 3.1e6 + final / 2 ** 32 * air.SAMPLE_RATE
    print(f"offset left after the corrections {left:.0f} Hz")
    assert abs(left) < 1000
    fixed = float_rx.evm_db(scaled(received, config), packet.data)
    ideal = float_rx.evm_db(float_rx.float_receive(capture, packet, tables), packet.data)
    print(f"EVM fixed {fixed:.2f} dB, float {ideal:.2f} dB")
    assert fixed < ideal + 1.0


def test_slips_move_the_windows_and_the_packet_end():
    tables = air.make_tables()
    config = settings(16)
    packet = air.transmit(tables, 16, lead=700, tail=1500, seed="test/rx/slips")
    capture = channel.receive(packet, profile="awgn", snr_db=30.0, ppm=250.0, seed="test/rx/slips")
    received = rx.receive(capture.samples, tables, config).packets[0]
    moved = rx.packet_slip_total(received)
    offsets = [w.start - received.decision.start - k * 576 for k, w in enumerate(received.windows)]
    print(f"slips {received.slips}, window offsets {offsets}, packet end {received.end}")
    assert received.slips and moved != 0
    assert offsets[-1] == moved
    assert all(w.slip == (k in [s[2] for s in received.slips]) for k, w in enumerate(received.windows))
    base = received.decision.start + config.timing.backoff + 512 + 17 * 576
    assert received.end == base + moved
