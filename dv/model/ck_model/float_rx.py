"""Floating-point receiver with perfect knowledge."""

import numpy as np

from .air import FFT_N, USED_BINS, natural_index, SAMPLE_RATE


def signed_bins():
    """Signed frequency of every natural FFT index."""
    k = np.arange(FFT_N)
    return np.where(k < FFT_N // 2, k, k - FFT_N)


def frequency_response(profile, delay=0.0):
    """Channel response on the natural FFT grid, with an extra delay in samples."""
    k = signed_bins()
    tau = np.arange(len(profile.taps))
    response = np.exp(-2j * np.pi * np.outer(k, tau) / FFT_N) @ profile.taps
    return response * np.exp(-2j * np.pi * k * delay / FFT_N)


def float_receive(capture, packet, tables, dead_known=True):
    """Equalize every data symbol by maximum-ratio combining.

    The receiver knows the transmit positions, the carrier offset and phase,
    the sampling offset and every antenna's channel. Each window starts in the
    middle of the prefix part that the longest channel leaves free of the
    previous symbol, which also keeps it clear of the interpolator's ringing
    at symbol edges under a sampling offset. With a sampling offset the
    window's mean delay, including the stretch across the window, is removed
    as a phase slope, and only the inter-carrier interference remains. Returns the data
    subcarriers, one row per symbol, in the order of tables.data_bins.
    """
    ratio = 1 + capture.ppm * 1e-6
    scale = packet.rms * FFT_N / np.sqrt(len(USED_BINS))
    k = signed_bins()
    data_index = natural_index(tables.data_bins)
    out = np.zeros((packet.num_data, len(data_index)), complex)

    # Centre the windows in the part of the prefix that every antenna leaves clean
    first = min(profile.first for profile in capture.profiles)
    last = max(len(profile.taps) - 1 for profile in capture.profiles)
    advance = (packet.cp - last - first) / 2

    for symbol in range(packet.num_data):
        body = packet.data_body(symbol)
        start = int(np.round((body - advance) / ratio))
        shift = start * ratio - body + (ratio - 1) * (FFT_N - 1) / 2
        n = start + np.arange(FFT_N)

        # Derotate, transform and combine every antenna
        numerator = np.zeros(FFT_N, complex)
        power = np.zeros(FFT_N)
        for antenna in range(capture.num_ant):
            if antenna in capture.dead and dead_known:
                continue
            phase = 2 * np.pi * capture.offset_hz / SAMPLE_RATE * n * ratio + capture.phase
            window = capture.samples[antenna, n] * np.exp(-1j * phase)
            spectrum = np.fft.fft(window)
            gain = scale * frequency_response(capture.profiles[antenna]) * np.exp(2j * np.pi * k * shift / FFT_N)
            numerator += np.conj(gain) * spectrum
            power += np.abs(gain) ** 2
        out[symbol] = numerator[data_index] / power[data_index]
    return out


def error_power(received, reference):
    """Mean squared error relative to the mean reference power."""
    return np.mean(np.abs(received - reference) ** 2) / np.mean(np.abs(reference) ** 2)


def evm_db(received, reference):
    return 10 * np.log10(error_power(received, reference))


def ideal_awgn_evm_db(snr_db, num_ant=1):
    """EVM of a perfect receiver on AWGN, where noise spreads over all 512 bins."""
    return -(snr_db + 10 * np.log10(FFT_N / len(USED_BINS)) + 10 * np.log10(num_ant))
