"""Indoor multipath, noise and front-end impairments."""

from dataclasses import dataclass, field

import numpy as np

from .air import SAMPLE_FULL_SCALE, SAMPLE_RATE
from .seeds import named_rng

INDOOR_MAX_SPREAD = 47
INDOOR_MAX_STRONGEST = 40
SHORT_SPAN = 16
DENSE_TAPS = 48
COARSE_WRAP_HZ = SAMPLE_RATE / 128
RESAMPLER_HALF_TAPS = 32
RESAMPLER_BETA = 8.0


@dataclass
class Profile:
    """Tap-spaced impulse response with unit energy; taps[first] is the first path."""
    taps: np.ndarray
    first: int
    strongest: int
    spread: int

    @property
    def strongest_delay(self):
        return self.strongest - self.first


def _rayleigh(rng, count):
    return (rng.standard_normal(count) + 1j * rng.standard_normal(count)) / np.sqrt(2)


def _finish(taps):
    taps = taps / np.sqrt(np.sum(np.abs(taps) ** 2))
    nonzero = np.flatnonzero(taps)
    first = int(nonzero[0])
    return Profile(taps=taps, first=first, strongest=int(np.argmax(np.abs(taps))),
                   spread=int(nonzero[-1] - first))


def indoor_geometry(rng, max_offset=8):
    """Delays of an indoor channel: first-path offset, strongest-path delay, spread, direct power."""
    offset = int(rng.integers(0, max_offset + 1))
    strong_delay = int(rng.integers(0, INDOOR_MAX_STRONGEST + 1))
    spread = int(rng.integers(max(strong_delay, 1), INDOOR_MAX_SPREAD + 1))
    direct_db = -10 * rng.random() if strong_delay > 0 else 0.0
    return offset, strong_delay, spread, direct_db


def indoor_profile(rng, max_offset=8, geometry=None):
    """Two clusters, a weak direct path and a strong echo placed independently.

    The first path sits max_offset samples at most after the reference, the
    strongest path 0 to 40 samples after it, and the spread stays under 48.
    The direct path is 0 to 10 dB below the strongest one when they differ.
    Antennas of one receiver share a geometry and differ in ray phases and
    powers.
    """
    if geometry is None:
        geometry = indoor_geometry(rng, max_offset)
    offset, strong_delay, spread, direct_db = geometry
    taps = np.zeros(offset + spread + 1, complex)
    phases = lambda count: np.exp(2j * np.pi * rng.random(count))

    # Place the two cluster heads
    taps[offset] = 10 ** (direct_db / 20) * phases(1)[0]
    taps[offset + strong_delay] = phases(1)[0]

    # Add decaying rays behind each head, kept 1 dB under the echo
    cap = 10 ** (-1 / 20)
    for head, head_db in ((offset, direct_db), (offset + strong_delay, 0.0)):
        delays = np.arange(1, offset + spread + 1 - head)
        if len(delays) == 0:
            continue
        power_db = head_db - 3 - delays * (20 / 12) + 3 * rng.standard_normal(len(delays))
        rays = 10 ** (power_db / 20) * phases(len(delays)) * (rng.random(len(delays)) < 0.6)
        rays = rays * np.minimum(1, cap / np.maximum(np.abs(rays), 1e-30))
        span = slice(head + 1, head + 1 + len(delays))
        taps[span] = np.where(np.abs(taps[span]) > 0, taps[span], rays)

    # Keep the last ray so the spread is exact
    if spread > strong_delay:
        taps[-1] = 10 ** (-18 / 20) * phases(1)[0]
    return _finish(taps)


def short_profile(rng, span=SHORT_SPAN, decay=4.0):
    """Rayleigh taps over span + 1 samples with an exponential power decay."""
    delays = np.arange(span + 1)
    taps = _rayleigh(rng, span + 1) * np.exp(-delays / (2 * decay))
    taps[0] = max(abs(taps[0]), 0.3) * np.exp(1j * np.angle(taps[0]))
    taps[-1] = max(abs(taps[-1]), 0.05) * np.exp(1j * np.angle(taps[-1]))
    return _finish(taps)


def dense_profile(rng, taps=DENSE_TAPS, decay=16.0):
    """Rayleigh taps on every sample of a 48-sample span."""
    delays = np.arange(taps)
    values = _rayleigh(rng, taps) * np.exp(-delays / (2 * decay))
    values[0] = max(abs(values[0]), 0.3) * np.exp(1j * np.angle(values[0]))
    values[-1] = max(abs(values[-1]), 0.05) * np.exp(1j * np.angle(values[-1]))
    return _finish(values)


def flat_profile(rng=None):
    return _finish(np.ones(1, complex))


PROFILES = {
    "awgn": flat_profile,
    "indoor": indoor_profile,
    "short": short_profile,
    "dense": dense_profile,
}


def apply_profile(samples, profile):
    return np.convolve(samples, profile.taps)[:len(samples)]


def apply_carrier_offset(samples, offset_hz, phase=0.0):
    n = np.arange(len(samples))
    return samples * np.exp(1j * (2 * np.pi * offset_hz / SAMPLE_RATE * n + phase))


def _kaiser_sinc(u):
    window = np.i0(RESAMPLER_BETA * np.sqrt(np.clip(1 - (u / RESAMPLER_HALF_TAPS) ** 2, 0, 1)))
    return np.sinc(u) * window / np.i0(RESAMPLER_BETA)


def resample(samples, ppm, delay=0.0):
    """Sample at t = n (1 + ppm 1e-6) + delay with a windowed-sinc interpolator."""
    ratio = 1 + ppm * 1e-6
    count = int(np.floor((len(samples) - 1 - delay) / ratio)) + 1
    padded = np.concatenate([np.zeros(RESAMPLER_HALF_TAPS, complex), samples,
                             np.zeros(RESAMPLER_HALF_TAPS + 1, complex)])
    out = np.zeros(count, complex)
    offsets = np.arange(-RESAMPLER_HALF_TAPS + 1, RESAMPLER_HALF_TAPS + 1)
    for start in range(0, count, 4096):
        t = np.arange(start, min(start + 4096, count)) * ratio + delay
        base = np.floor(t).astype(int)
        frac = t - base
        index = base[:, None] + offsets[None, :] + RESAMPLER_HALF_TAPS
        weights = _kaiser_sinc(offsets[None, :] - frac[:, None])
        out[start:start + len(t)] = np.sum(padded[index] * weights, axis=1)
    return out


def add_noise(samples, snr_db, reference_rms, rng):
    """Add complex white noise at snr_db below the reference complex RMS."""
    sigma = reference_rms * 10 ** (-snr_db / 20)
    return samples + sigma * _rayleigh(rng, len(samples))


def quantize(samples, gain=1.0, full_scale=SAMPLE_FULL_SCALE):
    """Round each component to the nearest integer (halves up) and saturate to 12 bits."""
    scaled = samples * gain
    re = np.clip(np.floor(scaled.real + 0.5), -full_scale, full_scale - 1).astype(np.int64)
    im = np.clip(np.floor(scaled.imag + 0.5), -full_scale, full_scale - 1).astype(np.int64)
    return re + 1j * im


@dataclass
class Capture:
    """Quantized samples of every antenna and the truth behind them."""
    samples: np.ndarray
    profiles: list
    offset_hz: float
    ppm: float
    snr_db: float
    phase: float = 0.0
    dead: list = field(default_factory=list)

    @property
    def num_ant(self):
        return self.samples.shape[0]

    def rx_position(self, tx_position):
        """Receive sample index of a transmit sample index."""
        return tx_position / (1 + self.ppm * 1e-6)


def receive(packet, num_ant=1, profile="awgn", snr_db=30.0, offset_hz=0.0, ppm=0.0,
            seed="capture", index=0, dead=(), dead_mode="noise", gain=1.0, shared_delays=True):
    """Pass a packet through independent per-antenna channels and 12-bit converters.

    Every antenna shares the carrier and sampling offsets. Indoor channels of
    the antennas share their delays unless shared_delays is false. A dead
    antenna gives only noise, or zeros when dead_mode is "zero". gain above 1
    drives the converter into saturation.
    """
    rng = named_rng(seed, index)
    phase = 2 * np.pi * rng.random()
    geometry = indoor_geometry(rng) if profile == "indoor" and shared_delays else None
    rows = []
    profiles = []
    for antenna in range(num_ant):
        if profile == "indoor":
            taps = indoor_profile(rng, geometry=geometry)
        else:
            taps = PROFILES[profile](rng)
        profiles.append(taps)
        if antenna in dead:
            faded = np.zeros(len(packet.samples), complex)
        else:
            faded = apply_profile(packet.samples, taps)
        moved = apply_carrier_offset(faded, offset_hz, phase)
        if ppm:
            moved = resample(moved, ppm)
        noisy = add_noise(moved, snr_db, packet.rms, rng)
        if antenna in dead and dead_mode == "zero":
            noisy = np.zeros_like(noisy)
        rows.append(quantize(noisy, gain))
    return Capture(samples=np.array(rows), profiles=profiles, offset_hz=offset_hz, ppm=ppm,
                   snr_db=snr_db, phase=phase, dead=list(dead))
