"""Pilot tracker model."""

from dataclasses import dataclass, field

import numpy as np

from .chest import K_CONSTANT, normalized_angle
from .fixed import as_int, round_shift, saturate, wrap

MOD32 = 1 << 32
HALF_SAMPLE = 1 << 28
ONE_SAMPLE = 1 << 29
SLOPE_LIMIT = 1 << 30
RATE_LIMIT = 1 << 28


def clamp(value, limit):
    return max(-limit, min(limit, int(value)))


@dataclass
class TrackSettings:
    phase_gain: int = 1
    freq_gain: int = 3
    slope_gain: int = 1
    rate_gain: int = 4
    nco_en: int = 1
    slip_en: int = 1
    cp_long: int = 0
    ant_mask: int = 0xF

    @property
    def period(self):
        return 640 if self.cp_long else 576


def signed_bins(pilot_bins):
    bins = as_int(pilot_bins)
    return np.where(bins >= 256, bins - 512, bins)


@dataclass
class Normalizer:
    sk: int
    skk: int
    x: int
    inv: int
    centred: np.ndarray


def normalizer(pilot_bins):
    """Fit constants that depend on the pilot positions only."""
    k = signed_bins(pilot_bins)
    sk = int(np.sum(k))
    centred = 16 * k - sk
    skk = int(np.sum(centred ** 2))
    x = skk.bit_length() - 1
    inv = (1 << 46) // (skk << (29 - x))
    return Normalizer(sk=sk, skk=skk, x=x, inv=inv, centred=centred)


def pilot_angles(y_re, y_im, h_re, h_im, pilot_qpsk, ant_mask):
    """theta_j of every pilot; y and h have one row per antenna and one column per pilot."""
    antennas = np.atleast_2d(y_re).shape[0]
    z_re = np.zeros(np.shape(pilot_qpsk), np.int64)
    z_im = np.zeros(np.shape(pilot_qpsk), np.int64)
    for a in range(antennas):
        if not (ant_mask >> a) & 1:
            continue
        yr, yi, hr, hi = (as_int(v[a]) for v in (y_re, y_im, h_re, h_im))
        z_re += (yr * hr + yi * hi) >> 4
        z_im += (yi * hr - yr * hi) >> 4
    codes = as_int(pilot_qpsk)
    s_i = 1 - 2 * (codes & 1)
    s_q = 1 - 2 * ((codes >> 1) & 1)
    u_re = s_i * z_re + s_q * z_im
    u_im = s_i * z_im - s_q * z_re
    return np.array([normalized_angle(int(r), int(i)) for r, i in zip(u_re, u_im)])


def nco_delta(fr, cp_long):
    """Correction for a frequency state, fr per sample in 2^-32 turn."""
    fr_short = int(saturate(int(fr) >> 8, 24)[0])
    return int(saturate(round_shift(fr_short * K_CONSTANT[cp_long], 16), 22)[0])


@dataclass
class InFlight:
    version: int
    fc: int
    off: int


@dataclass
class SymbolTrack:
    """Everything the tracker emits for one data symbol."""
    index: int
    phase: int
    slope: int
    correction: int = None
    slip_late: int = None
    dp: int = 0
    ds: int = 0
    cycle: int = None
    applied: bool = True


@dataclass
class Tracker:
    """Filter state of one packet, stepped once per data symbol."""
    settings: TrackSettings
    norm: Normalizer
    pilot_bins: np.ndarray
    ph: int = 0
    fr: int = 0
    sl: int = 0
    rt: int = 0
    nco: InFlight = None
    slip_shift: int = None
    last_version: int = 1
    history: list = field(default_factory=list)

    def start(self, chest_delta):
        period = self.settings.period
        d0 = int(saturate(chest_delta, 22)[0]) if chest_delta is not None else 0
        self.fr = int(wrap(d0 * period, 32))
        self.ph = (self.fr >> 1) % MOD32
        self.sl = 0
        self.rt = 0
        self.nco = InFlight(version=1, fc=d0 * period, off=(d0 * 511) >> 1)
        self.slip_shift = None
        self.last_version = 1

    def step(self, index, theta, nco_ver, slip_flag):
        """Track one data symbol from its pilot angles and tag fields."""
        s = self.settings
        k = signed_bins(self.pilot_bins)

        # Predict the symbol from the state and the corrections in flight
        c = int(self.nco is not None and nco_ver == self.nco.version)
        l = int(self.slip_shift is not None and bool(slip_flag))
        php = (self.ph + self.fr - (self.nco.off if c else 0)) % MOD32
        frp = self.fr - (self.nco.fc if c else 0)
        slp = clamp(self.sl + self.rt + (self.slip_shift if l else 0), SLOPE_LIMIT)
        if c:
            self.nco = None
        if l:
            self.slip_shift = None
        phq = int(round_shift(php, 16)) % (1 << 16)
        slq = int(saturate(round_shift(slp, 14), 16)[0])

        # Fit a line through the residuals
        pred = ((phq * 256 + 128 + slq * k) % (1 << 24)) >> 8
        e = np.clip(wrap(as_int(theta) - pred, 16), -8192, 8191)
        se = int(np.sum(e))
        ske = int(np.sum(self.norm.centred * e))
        p7 = ske >> 7
        ds = int(saturate(round_shift(p7 * self.norm.inv, self.norm.x - 2), 16)[0])
        dp = int(saturate(round_shift(se * 256 - ds * self.norm.sk, 12), 16)[0])

        # Update both loops
        self.ph = (php + (dp << (16 - s.phase_gain))) % MOD32
        self.fr = int(wrap(frp + (dp << (16 - s.freq_gain)), 32))
        self.sl = clamp(slp + ((ds << 14) >> s.slope_gain), SLOPE_LIMIT)
        self.rt = clamp(self.rt + ((ds << 14) >> s.rate_gain), RATE_LIMIT)
        result = SymbolTrack(index=index, phase=int(round_shift(self.ph, 16)) % (1 << 16),
                             slope=int(saturate(round_shift(self.sl, 14), 16)[0]), dp=dp, ds=ds)

        # Issue an NCO correction
        if s.nco_en and self.nco is None and nco_ver == self.last_version:
            delta = nco_delta(self.fr, s.cp_long)
            if delta != 0:
                version = (nco_ver + 1) % 16
                self.nco = InFlight(version=version, fc=delta * s.period, off=(delta * 511) >> 1)
                self.last_version = version
                result.correction = delta

        # Request a window slip
        if s.slip_en and self.slip_shift is None and abs(self.sl) > HALF_SAMPLE:
            late = int(self.sl < 0)
            self.slip_shift = ONE_SAMPLE if late else -ONE_SAMPLE
            result.slip_late = late

        self.history.append(result)
        return result

