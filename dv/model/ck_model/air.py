"""Air interface tables and transmitter."""

from dataclasses import dataclass

import numpy as np

from .seeds import named_rng

FFT_N = 512
CP_SHORT = 64
CP_LONG = 128
SHORT_LEN = 64
SHORT_REPEATS = 16
USED_HALF = 200
NUM_PILOTS = 16
NUM_DATA_BINS = 384
SAMPLE_RATE = 1.15e9
SUBCARRIER_SPACING = SAMPLE_RATE / FFT_N
SAMPLE_FULL_SCALE = 2048

# Complex RMS of every section of a packet, in LSBs of the 12-bit input.
# A component then has an RMS of 362, 15 dB below full scale.
DEFAULT_RMS = 512.0

USED_BINS = np.concatenate([np.arange(-USED_HALF, 0), np.arange(1, USED_HALF + 1)])
PILOT_BINS = np.array([sign * (12 + 25 * i) for sign in (-1, 1) for i in range(8)])
PILOT_BINS.sort()

MODULATION_LEVELS = {"qpsk": 2, "16qam": 4, "64qam": 8}


def natural_index(bins):
    """Map signed bins to FFT output indices 0..511."""
    return np.mod(np.asarray(bins), FFT_N)


def symbol_period(cp):
    return cp + FFT_N


def qpsk_value(code):
    """Unit QPSK point of a code, bit 0 negative I, bit 1 negative Q."""
    code = np.asarray(code)
    re = 1 - 2 * (code & 1)
    im = 1 - 2 * ((code >> 1) & 1)
    return (re + 1j * im) / np.sqrt(2)


def qpsk_code(value):
    value = np.asarray(value)
    return (value.real < 0).astype(int) | ((value.imag < 0).astype(int) << 1)


def coef_value(code):
    """Signed coefficient of a 2-bit code, bit 1 sign, bit 0 magnitude 3."""
    code = np.asarray(code)
    magnitude = np.where(code & 1, 3, 1)
    return np.where(code & 2, -magnitude, magnitude)


def quantize_coefficients(sequence):
    """Quantize each component of a sequence to a 2-bit coefficient code.

    A component takes magnitude 3 when its size reaches the per-component RMS
    of the whole sequence. With levels 1 and 3 that threshold is the midpoint
    of the best uniform four-level quantizer for a Gaussian component.
    """
    parts = np.stack([sequence.real, sequence.imag], axis=-1)
    threshold = np.sqrt(np.mean(parts ** 2))
    sign = (parts < 0).astype(int)
    large = (np.abs(parts) >= threshold).astype(int)
    return (sign << 1) | large


def time_from_bins(bins_natural):
    """Inverse FFT scaled to unit complex RMS over the active bins."""
    active = np.count_nonzero(bins_natural)
    size = len(bins_natural)
    return np.fft.ifft(bins_natural) * size / np.sqrt(active)


@dataclass
class AirTables:
    short_bins: np.ndarray
    short: np.ndarray
    short_coef: np.ndarray
    long_qpsk: np.ndarray
    long_bins: np.ndarray
    long: np.ndarray
    long_coef: np.ndarray
    pilot_bins: np.ndarray
    pilot_qpsk: np.ndarray
    pilot_mask: np.ndarray
    data_bins: np.ndarray

    @property
    def pilot_values(self):
        return qpsk_value(self.pilot_qpsk)


def make_tables(seed="air"):
    """Build the short and long sequences and the pilot table from a named seed."""

    # Draw the short sequence on every 8th bin
    rng = named_rng(seed + "/short")
    short_grid = np.zeros(SHORT_LEN, complex)
    short_used = np.concatenate([np.arange(-USED_HALF // 8, 0), np.arange(1, USED_HALF // 8 + 1)])
    short_grid[np.mod(short_used, SHORT_LEN)] = qpsk_value(rng.integers(0, 4, len(short_used)))
    short = time_from_bins(short_grid)

    # Draw the long sequence on every used bin
    rng = named_rng(seed + "/long")
    long_qpsk = np.zeros(FFT_N, int)
    long_qpsk[natural_index(USED_BINS)] = rng.integers(0, 4, len(USED_BINS))
    long_bins = np.zeros(FFT_N, complex)
    long_bins[natural_index(USED_BINS)] = qpsk_value(long_qpsk[natural_index(USED_BINS)])
    long = time_from_bins(long_bins)

    # Draw the pilot values
    rng = named_rng(seed + "/pilot")
    pilot_qpsk = rng.integers(0, 4, NUM_PILOTS)
    pilot_mask = np.zeros(FFT_N, bool)
    pilot_mask[natural_index(PILOT_BINS)] = True

    data_bins = np.array([b for b in USED_BINS if b not in set(PILOT_BINS.tolist())])

    return AirTables(
        short_bins=short_grid,
        short=short,
        short_coef=quantize_coefficients(short),
        long_qpsk=long_qpsk,
        long_bins=long_bins,
        long=long,
        long_coef=quantize_coefficients(long),
        pilot_bins=PILOT_BINS.copy(),
        pilot_qpsk=pilot_qpsk,
        pilot_mask=pilot_mask,
        data_bins=data_bins,
    )


def constellation(modulation, count, rng):
    """Random points of a square constellation with unit average power."""
    levels = MODULATION_LEVELS[modulation]
    axis = 2 * np.arange(levels) - (levels - 1)
    scale = np.sqrt(2 * np.mean(axis.astype(float) ** 2))
    re = axis[rng.integers(0, levels, count)]
    im = axis[rng.integers(0, levels, count)]
    return (re + 1j * im) / scale


@dataclass
class Packet:
    samples: np.ndarray
    cp: int
    num_data: int
    modulation: str
    rms: float
    short_start: int
    ls1_start: int
    data: np.ndarray

    @property
    def period(self):
        return symbol_period(self.cp)

    @property
    def ls1_body(self):
        return self.ls1_start + self.cp

    @property
    def ls2_body(self):
        return self.ls1_body + self.period

    def data_body(self, index):
        return self.ls1_body + (2 + index) * self.period

    @property
    def end(self):
        return self.ls1_start + (2 + self.num_data) * self.period


def data_symbol_bins(tables, data):
    """Place data and pilots of one symbol on the natural FFT grid."""
    bins = np.zeros(FFT_N, complex)
    bins[natural_index(tables.data_bins)] = data
    bins[natural_index(tables.pilot_bins)] = tables.pilot_values
    return bins


def transmit(tables, num_data, cp=CP_SHORT, modulation="qpsk", seed="payload", packet=0,
             rms=DEFAULT_RMS, lead=0, tail=0):
    """Build one packet at a complex RMS of rms LSBs, with silent lead and tail."""
    rng = named_rng(seed, packet)
    scale = rms * FFT_N / np.sqrt(len(USED_BINS))

    # Assemble the preamble
    short_section = np.tile(tables.short * rms, SHORT_REPEATS)
    long_body = tables.long * rms
    ls1 = np.concatenate([long_body[FFT_N - cp:], long_body])

    # Modulate the data symbols
    data = constellation(modulation, num_data * NUM_DATA_BINS, rng).reshape(num_data, NUM_DATA_BINS)
    symbols = []
    for row in data:
        body = np.fft.ifft(data_symbol_bins(tables, row)) * scale
        symbols.append(np.concatenate([body[FFT_N - cp:], body]))

    parts = [np.zeros(lead, complex), short_section, ls1, -ls1] + symbols + [np.zeros(tail, complex)]
    return Packet(
        samples=np.concatenate(parts),
        cp=cp,
        num_data=num_data,
        modulation=modulation,
        rms=rms,
        short_start=lead,
        ls1_start=lead + SHORT_LEN * SHORT_REPEATS,
        data=data,
    )
