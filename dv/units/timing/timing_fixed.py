"""Bit-exact model of the fine timing arithmetic."""

from dataclasses import dataclass

import numpy as np

FFT_N = 512
SIDX_MASK = 0xFFFF
QUANT_SHIFT = 5
Q_MIN, Q_MAX = -32, 31
FR_SHIFT = 6
REASON_OK, REASON_LATE, REASON_NO_PATH, REASON_POLARITY, REASON_WEAK = range(5)
REASON_NAMES = ["ok", "late", "no path", "polarity", "weak"]


@dataclass
class TimingSettings:
    nc: int
    backoff: int
    search_offset: int
    search_len: int
    tol: int
    peak_frac: int
    cp_long: bool

    @property
    def period(self):
        return 640 if self.cp_long else 576


@dataclass
class TimingDecision:
    ok: bool
    reason: int
    start: int
    estimate: int
    theta1: int
    theta2: int
    p1: int
    lambda1: int = 0
    lambda2: int = 0
    polarity: int = 0

    def fields(self):
        return {name: getattr(self, name)
                for name in ("ok", "reason", "start", "estimate", "theta1", "theta2", "p1")}


def coef_value(codes):
    codes = np.asarray(codes, dtype=np.int64)
    magnitude = np.where(codes & 1, 3, 1)
    return np.where(codes & 2, -magnitude, magnitude)


def quantize(components):
    """Keep bits 10..5 of a 12-bit component, rounded half up and saturated."""
    values = (np.asarray(components, dtype=np.int64) + (1 << (QUANT_SHIFT - 1))) >> QUANT_SHIFT
    return np.clip(values, Q_MIN, Q_MAX)


def correlate(re, im, codes):
    """F(t) = sum over n of conj(c(n)) q(t + n) for every full window, exact integers."""
    coef = coef_value(codes)
    c = coef[:, 0] + 1j * coef[:, 1]
    q = quantize(re) + 1j * quantize(im)
    f = np.correlate(q, c, mode="valid")
    return np.rint(f.real).astype(np.int64), np.rint(f.imag).astype(np.int64)


def round_corr(values):
    return (values + (1 << (FR_SHIFT - 1))) >> FR_SHIFT


def metrics(samples, codes):
    """Rounded correlations per antenna and lambda for every position t (window start)."""
    fr_re, fr_im = [], []
    for row in samples:
        f_re, f_im = correlate(np.real(row), np.imag(row), codes)
        fr_re.append(round_corr(f_re))
        fr_im.append(round_corr(f_im))
    fr_re = np.array(fr_re)
    fr_im = np.array(fr_im)
    lam = np.sum(fr_re ** 2 + fr_im ** 2, axis=0)
    return fr_re, fr_im, lam


def fine_timing(samples, codes, settings, fall_index, base_sidx=0, late=False):
    """Decision for a capture whose sample 0 carries sample index base_sidx.

    samples is an array of integer complex samples, one row per antenna, and
    fall_index the capture index of the plateau fall.
    """
    samples = np.atleast_2d(samples)
    fr_re, fr_im, lam = metrics(samples, codes)
    period = settings.period
    nc = settings.nc

    # Open the search
    theta_s = fall_index + settings.search_offset
    if theta_s < 0:
        raise ValueError("search opens before the capture")

    def energy(theta):
        return int(np.sum(lam[theta:theta + nc]))

    def need(last):
        if last + nc > len(lam):
            raise ValueError("capture too short for the searches")

    # Search LS1
    if settings.search_len > 0:
        positions = np.arange(theta_s, theta_s + settings.search_len)
        need(positions[-1] + period + settings.tol)
        energies = np.array([energy(t) for t in positions])
        theta1 = int(positions[np.argmax(energies)])
        p1 = int(positions[np.argmax(lam[positions])])
        lambda1 = int(lam[p1])
        fr1 = (fr_re[:, p1], fr_im[:, p1])
    else:
        theta1 = p1 = theta_s
        lambda1 = 0
        fr1 = (np.zeros(len(samples), np.int64), np.zeros(len(samples), np.int64))

    # Take the path one period after p1
    check = p1 + period
    need(check)
    lambda2 = int(lam[check])
    fr2 = (fr_re[:, check], fr_im[:, check])

    # Search LS2
    positions = np.arange(theta1 + period - settings.tol, theta1 + period + settings.tol + 1)
    need(positions[-1])
    energies = np.array([energy(t) for t in positions])
    theta2 = int(positions[np.argmax(energies)])
    energy2 = int(np.max(energies))

    # Check the paths
    polarity = int(np.sum(fr2[0] * fr1[0] + fr2[1] * fr1[1]))
    if late:
        reason = REASON_LATE
    elif lambda1 == 0 or energy2 == 0:
        reason = REASON_NO_PATH
    elif polarity >= 0:
        reason = REASON_POLARITY
    elif 256 * lambda2 < settings.peak_frac * lambda1:
        reason = REASON_WEAK
    else:
        reason = REASON_OK

    # Average the window starts and back off
    spread = theta2 - theta1 - period
    estimate = theta1 + (spread >> 1)
    start = estimate - settings.backoff

    def sidx(value):
        return (base_sidx + value) & SIDX_MASK

    return TimingDecision(ok=reason == REASON_OK, reason=reason, start=sidx(start),
                          estimate=sidx(estimate), theta1=sidx(theta1), theta2=sidx(theta2),
                          p1=sidx(p1), lambda1=lambda1, lambda2=lambda2, polarity=polarity)
