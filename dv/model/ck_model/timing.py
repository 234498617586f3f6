"""Fine timing model."""

from dataclasses import dataclass

import numpy as np

from .air import coef_value
from .fixed import as_int

SIDX_MOD = 1 << 16
PIDX_W = 15

REASON_OK = 0
REASON_LATE = 1
REASON_NO_PATH = 2
REASON_POLARITY = 3
REASON_WEAK = 4


@dataclass
class TimingSettings:
    nc: int = 32
    backoff: int = 16
    search_offset: int = -32
    search_len: int = 256
    tol: int = 16
    ls2_peak_frac: int = 64
    cp_long: int = 0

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
    lambda1: int
    lambda2: int
    polarity: int

    @property
    def start_sidx(self):
        return self.start % SIDX_MOD

    @property
    def estimate_sidx(self):
        return self.estimate % SIDX_MOD


def quantize_input(samples):
    """Keep bits 10 to 5 of each component, rounded half up, clamped to 6 bits."""
    re = np.clip((as_int(samples.real) + 16) >> 5, -32, 31)
    im = np.clip((as_int(samples.imag) + 16) >> 5, -32, 31)
    return re, im


def coefficients(long_coef):
    """Complex coefficient values c(n) from the 2-bit code table."""
    codes = np.asarray(long_coef)
    return coef_value(codes[:, 0]), coef_value(codes[:, 1])


def correlate(samples, long_coef, first, count):
    """Exact F(theta) of one antenna for positions first .. first + count - 1.

    samples holds derotated integer samples indexed by absolute sample number.
    Returns the rounded parts Fr as two integer arrays.
    """
    cr, ci = coefficients(long_coef)
    length = len(cr)
    qr, qi = quantize_input(samples[first:first + count + length - 1])
    if len(qr) < count + length - 1:
        raise ValueError("samples end before the last correlation window")

    # Expand conj(c) q into real arithmetic
    windows_r = np.lib.stride_tricks.sliding_window_view(qr, length)
    windows_i = np.lib.stride_tricks.sliding_window_view(qi, length)
    f_re = windows_r @ cr + windows_i @ ci
    f_im = windows_i @ cr - windows_r @ ci

    # Round to 12 bits per part
    return (f_re + 32) >> 6, (f_im + 32) >> 6


def path_metric(rounded):
    """lambda(theta) summed over antennas from a list of (Fr.re, Fr.im) pairs."""
    return sum(as_int(re) ** 2 + as_int(im) ** 2 for re, im in rounded)


def energy_metric(lam, nc):
    """Forward sum of nc lambda values, defined where all of them exist."""
    cumulative = np.concatenate([[0], np.cumsum(lam)])
    return cumulative[nc:] - cumulative[:-nc]


def last_near_maximum(energy):
    """Index of the last position whose S comes within 1/64 of the window's largest S.

    A position is near the maximum when S + floor(S / 64) reaches it, so an
    all-zero window gives its last position.
    """
    energy = np.asarray(energy, dtype=np.int64)
    near = np.flatnonzero(energy + (energy >> 6) >= energy.max())
    return int(near[-1])


def start_before_origin(start, origin):
    """LATE when the pair of the LS1 window start lies before the acquisition origin pair.

    floor(start / 2) - origin is read as a signed 15-bit number, so either
    argument may be an absolute number or its index.
    """
    half = 1 << (PIDX_W - 1)
    return ((start >> 1) - origin + half) % (1 << PIDX_W) - half < 0


def fine_timing(samples, long_coef, fall, settings, late=False, origin=None):
    """Run both searches on derotated samples of every antenna.

    samples has one row per antenna indexed by absolute sample number, and
    fall is the absolute sample number of the plateau fall. Positions in the
    result are absolute sample numbers; their 16-bit indices are the values
    modulo 2^16. late is the opening-deadline verdict, and origin, when
    given, is the derotator's acquisition origin pair, which the window start
    must not precede.
    """
    period = settings.period
    nc = max(1, settings.nc)
    tol = settings.tol
    theta_s = fall + settings.search_offset

    # Compute every metric the searches can read
    last_position = theta_s + max(settings.search_len, 1) + period + tol + nc
    count = last_position - theta_s + 1
    rounded = [correlate(row, long_coef, theta_s, count) for row in samples]
    lam = path_metric(rounded)
    energy = energy_metric(lam, nc)

    # Search LS1 for the energy window and the strongest path
    if settings.search_len == 0:
        theta1 = p1 = theta_s
        lambda1 = 0
        fr1 = [(0, 0) for _ in rounded]
    else:
        span = slice(0, settings.search_len)
        theta1 = theta_s + last_near_maximum(energy[span])
        p1 = theta_s + int(np.argmax(lam[span]))
        lambda1 = int(lam[p1 - theta_s])
        fr1 = [(int(re[p1 - theta_s]), int(im[p1 - theta_s])) for re, im in rounded]

    # Read the check position one period after the strongest path
    check = p1 + period - theta_s
    lambda2 = int(lam[check])
    fr2 = [(int(re[check]), int(im[check])) for re, im in rounded]
    polarity = sum(a[0] * b[0] + a[1] * b[1] for a, b in zip(fr1, fr2))

    # Search LS2 around theta1 + P
    low = theta1 + period - tol - theta_s
    theta2 = theta1 + period - tol + last_near_maximum(energy[low:low + 2 * tol + 1])

    # Place the window between both maxima
    d = theta2 - theta1 - period
    estimate = theta1 + (d >> 1)
    start = estimate - settings.backoff

    # Decide in order of priority
    if late or (origin is not None and start_before_origin(start, origin)):
        reason = REASON_LATE
    elif lambda1 == 0 or not energy[low:low + 2 * tol + 1].any():
        reason = REASON_NO_PATH
    elif polarity >= 0:
        reason = REASON_POLARITY
    elif 256 * lambda2 < settings.ls2_peak_frac * lambda1:
        reason = REASON_WEAK
    else:
        reason = REASON_OK

    return TimingDecision(ok=reason == REASON_OK, reason=reason, start=start,
                          estimate=estimate, theta1=theta1, theta2=theta2, p1=p1,
                          lambda1=lambda1, lambda2=lambda2, polarity=polarity)
