"""Packet detector model."""

import numpy as np

from ck_model import air, channel, common, detect, measure
from ck_model.fixed import wrap


def cordic(x, y):
    return common.cordic_angle(x, y, 20, 16)


def packet_capture(offset_hz=0.0, snr_db=20.0, num_ant=1, lead=800, profile="short", seed="test/detect", index=0):
    tables = air.make_tables()
    packet = air.transmit(tables, 2, lead=lead, tail=1500)
    capture = channel.receive(packet, num_ant=num_ant, profile=profile, snr_db=snr_db,
                              offset_hz=offset_hz, seed=seed, index=index)
    return tables, packet, capture


def test_lag_product_within_rounding_of_float():
    tables, packet, capture = packet_capture(num_ant=2)
    settings = detect.DetectSettings()
    met = detect.metrics(capture.samples, tables.short_coef, settings)
    x = capture.samples.astype(complex)
    lagged = np.zeros_like(x)
    lagged[:, 64:] = x[:, :-64]
    product = np.sum(x * np.conj(lagged), axis=0) / 16
    energy = np.sum(np.abs(x) ** 2, axis=0) / 16
    kernel = np.ones(64)
    p_float = np.convolve(product, kernel)[:len(product)]
    r_float = np.convolve(energy, kernel)[:len(energy)]
    assert np.max(np.abs(met.p_re - p_float.real)) <= 32
    assert np.max(np.abs(met.p_im - p_float.imag)) <= 32
    assert np.max(np.abs(met.r_window - r_float)) <= 32
    assert np.array_equal(met.r_both[64:], met.r_window[64:] + met.r_window[:-64])


def test_plateau_follows_the_float_ratio():
    tables, packet, capture = packet_capture(snr_db=15.0, profile="awgn")
    settings = detect.DetectSettings()
    met = detect.metrics(capture.samples, tables.short_coef, settings)
    ratio = (met.p_re.astype(float) ** 2 + met.p_im.astype(float) ** 2) / np.maximum(met.r_both / 2.0, 1) ** 2
    threshold = settings.plateau_frac / 256
    clear = np.abs(ratio - threshold) > 0.05 * threshold + 0.01
    assert np.array_equal(met.plateau[clear], (ratio > threshold)[clear])
    section = slice(packet.short_start + 200, packet.ls1_start - 10)
    assert met.plateau[section].all()
    peaks = met.confirm[section][:64 * 10].reshape(10, 64)
    assert peaks.any(axis=1).all()


def test_acquisition_of_a_packet():
    for offset in (0.0, 4e6, -8e6, 8.9e6):
        tables, packet, capture = packet_capture(offset_hz=offset)
        result = detect.detect(capture.samples, tables.short_coef, detect.DetectSettings(), angle_of=cordic)
        kinds = [event.kind for event in result.events]
        acq = result.acquisition
        measured = acq.angle / 65536 / 64 * air.SAMPLE_RATE
        print(f"offset {offset / 1e6:+.2f} MHz: events {kinds}, estimate {measured / 1e6:+.4f} MHz")
        assert kinds == ["agc_freeze", "acq_valid", "fall_valid"]
        assert packet.short_start <= acq.trigger < packet.short_start + 256
        assert packet.ls1_start <= acq.fall < packet.ls1_start + 96
        assert abs(measured - offset) < 44.9e3
        assert acq.incr == wrap(-(acq.angle * 1024), 32)


def test_noise_alone_never_acquires():
    tables = air.make_tables()
    rng = np.random.default_rng(21)
    noise = channel.quantize(channel.add_noise(np.zeros(20000, complex), 0.0, 512.0, rng))[None, :]
    result = detect.detect(noise, tables.short_coef, detect.DetectSettings(), angle_of=cordic)
    assert result.acquisition is None
    freezes = sum(event.kind == "agc_freeze" for event in result.events)
    releases = sum(event.kind == "false_trig" for event in result.events)
    assert freezes - releases in (0, 1)


def test_false_trigger_then_real_packet():
    tables = air.make_tables()
    packet = air.transmit(tables, 2, lead=3000, tail=1500)
    rng = np.random.default_rng(3)
    burst = np.tile(rng.standard_normal(64) + 1j * rng.standard_normal(64), 12) * 360
    samples = packet.samples.copy()
    samples[200:200 + len(burst)] += burst
    capture = channel.quantize(channel.add_noise(samples, 25.0, 512.0, rng))[None, :]
    result = detect.detect(capture, tables.short_coef, detect.DetectSettings(), angle_of=cordic)
    kinds = [event.kind for event in result.events]
    print(f"events {[(event.kind, event.sample) for event in result.events]}")
    assert kinds[:2] == ["agc_freeze", "false_trig"]
    assert result.events[0].sample < 1000
    assert result.acquisition is not None
    assert packet.short_start <= result.acquisition.trigger < packet.ls1_start


def test_dense_channel_acquired_at_reset_confirm():
    tables = air.make_tables()
    for index in (2, 7, 18):
        packet = air.transmit(tables, 1, lead=700, tail=1400, seed="measure/payload", packet=index)
        capture = channel.receive(packet, profile="dense", snr_db=30.0, seed="measure/evm/dense", index=index)
        outcomes = {}
        for confirm in (40, measure.RESET_CONFIRM_FRAC):
            settings = detect.DetectSettings(confirm_frac=confirm)
            result = detect.detect(capture.samples, tables.short_coef, settings)
            outcomes[confirm] = [(event.kind, event.sample) for event in result.events]
        reset = outcomes[measure.RESET_CONFIRM_FRAC]
        print(f"dense packet {index}: confirm 40/256 {outcomes[40]}, reset confirm {reset}")

        # Miss the confirm at the old threshold, acquire at the reset one
        first = outcomes[40][:2]
        assert first[0][0] == "agc_freeze" and first[1] == ("false_trig", first[0][1] + 512)
        assert [kind for kind, _ in reset] == ["agc_freeze", "acq_valid", "fall_valid"]
        assert packet.ls1_start <= reset[2][1] < packet.ls1_start + 96


def test_tone_is_abandoned_at_the_fall_timeout():
    tables = air.make_tables()
    assert detect.DetectSettings().fall_timeout == measure.RESET_FALL_TIMEOUT == 1152

    # Hold the plateau and the confirm with a tone at -fs/16
    n = np.arange(6000)
    tone = channel.quantize(512.0 * np.exp(-2j * np.pi * n / 16))[None, :]
    for timeout in (measure.RESET_FALL_TIMEOUT, 2048):
        settings = detect.DetectSettings(confirm_frac=measure.RESET_CONFIRM_FRAC, fall_timeout=timeout)
        result = detect.detect(tone, tables.short_coef, settings)
        events = [(event.kind, event.sample) for event in result.events]
        print(f"fall timeout {timeout}: {events[:4]}")
        trigger = events[0][1]
        assert [kind for kind, _ in events[:3]] == ["agc_freeze", "acq_valid", "false_trig"]
        assert events[1][1] == trigger + settings.acc_len
        assert events[2][1] == trigger + timeout
        assert events[3] == ("agc_freeze", trigger + timeout + settings.plateau_hold)
        assert result.acquisition is None


def test_run_follows_arm_and_rearm():
    tables, packet, capture = packet_capture(snr_db=20.0, profile="awgn")
    samples = np.concatenate([capture.samples, capture.samples], axis=1)
    length = capture.samples.shape[1]
    settings = detect.DetectSettings()

    # Stay done without a rearm
    result = detect.run(samples, tables.short_coef, settings)
    assert [event.kind for event in result.events] == ["agc_freeze", "acq_valid", "fall_valid"]

    # Take the second copy after a rearm
    result = detect.run(samples, tables.short_coef, settings, rearm={length})
    assert len(result.acquisitions) == 2
    assert result.acquisitions[1].trigger - result.acquisitions[0].trigger == length
    assert result.acquisitions[1].incr == result.acquisitions[0].incr

    # Drop the first accumulation with the arm level
    arm = np.ones(samples.shape[1], bool)
    trigger = result.acquisitions[0].trigger
    arm[trigger + 100:trigger + 102] = False
    dropped = detect.run(samples, tables.short_coef, settings, arm=arm, rearm={length})
    kinds = [event.kind for event in dropped.events]
    print(f"events with the arm level low in the accumulation: {kinds}")
    assert "false_trig" not in kinds[:2] and kinds[0] == "agc_freeze"
    assert dropped.acquisitions[0].trigger > trigger + 102
    fall = dropped.events[-1]
    assert fall.kind == "fall_valid" and fall.strobe == fall.sample + settings.plateau_hold - 1


def test_live_settings_reach_only_later_counts():
    plateau = np.zeros(200, bool)
    plateau[10:31] = True
    plateau[32:120] = True
    count = len(plateau)
    met = detect.Metrics(p_re=np.zeros(count, np.int64), p_im=np.zeros(count, np.int64), r_window=None,
                         r_both=None, plateau=plateau, confirm=np.ones(count, bool),
                         block_shift=np.zeros(count, np.int64))
    settings = detect.DetectSettings(plateau_hold=8, acc_len=4, fall_timeout=1000)

    def events(changes):
        found = detect.run(None, None, settings, met=met, angle_of=lambda x, y: 0, changes=changes)
        return [(event.kind, event.sample) for event in found.events]

    # Start the run count after sample 9 with the hold in force there
    short_hold = detect.DetectSettings(plateau_hold=2, acc_len=4, fall_timeout=1000)
    assert events([])[0] == ("agc_freeze", 17)
    assert events([(9, short_hold)])[0] == ("agc_freeze", 11)
    assert events([(10, short_hold)])[0] == ("agc_freeze", 17)

    # Take the length at the trigger
    long_length = detect.DetectSettings(plateau_hold=8, acc_len=30, fall_timeout=1000)
    assert events([(17, long_length)])[:2] == [("agc_freeze", 17), ("false_trig", 31)]
    assert events([(18, long_length)])[:2] == [("agc_freeze", 17), ("acq_valid", 21)]

    # Take the timeout at the trigger
    short_timeout = detect.DetectSettings(plateau_hold=8, acc_len=4, fall_timeout=10)
    assert events([(17, short_timeout)])[:3] == [("agc_freeze", 17), ("acq_valid", 21), ("false_trig", 27)]
    assert ("false_trig", 27) not in events([(18, short_timeout)])
