"""Bit-exact model of the packet detector arithmetic."""

from dataclasses import dataclass, field

import numpy as np

LAG = 64
WINDOW = 64
HALF = 32
PRODUCT_SHIFT = 4
NORM_W = 11
ACC_NORM_W = 15
ACC_TERM_W = 18
CORDIC_IN_W = 20
CORDIC_SHIFT = 9
CORDIC_ITER = 16
ANGLE_W = 16
INCR_SHIFT = 10
SIDX_MOD = 1 << 16

IDLE, SEARCH, ACC, FALL, DONE = range(5)


@dataclass
class Settings:
    plateau_frac: int = 128
    plateau_hold: int = 32
    acc_len: int = 512
    confirm_frac: int = 64
    fall_timeout: int = 2048


@dataclass
class Event:
    kind: str
    sidx: int
    value: tuple = ()


@dataclass
class Trace:
    plateau: np.ndarray = None
    confirm: np.ndarray = None
    p_re: np.ndarray = None
    p_im: np.ndarray = None
    r: np.ndarray = None
    shift: np.ndarray = None
    events: list = field(default_factory=list)


def coef_value(code):
    code = np.asarray(code)
    magnitude = np.where(code & 1, 3, 1)
    return np.where(code & 2, -magnitude, magnitude)


def bit_length(values):
    values = np.asarray(values, dtype=np.int64)
    out = np.zeros(values.shape, dtype=np.int64)
    work = values.copy()
    while np.any(work > 0):
        out += work > 0
        work >>= 1
    return out


def round_shift(values, shift):
    return (np.asarray(values, dtype=np.int64) + (1 << (shift - 1))) >> shift


def delayed(values, lag):
    """Values lag samples earlier, zero before the first sample."""
    out = np.zeros_like(values)
    out[lag:] = values[:-lag]
    return out


def moving_sum(values, length):
    total = np.cumsum(values)
    return total - delayed(total, length)


def saturate(values, width):
    high = (1 << (width - 1)) - 1
    return np.clip(values, -high - 1, high)


def coefficient_power(short_coef):
    """Sum of |q_k|^2 over the 64 short-sequence coefficients."""
    values = coef_value(np.asarray(short_coef))
    return int(np.sum(values.astype(np.int64) ** 2))


def metrics(x_re, x_im, short_coef, settings):
    """Per-sample plateau and confirm decisions for antenna rows of samples.

    x_re and x_im are integer arrays of shape (antennas, samples); samples
    before the first one are zero.
    """
    x_re = np.atleast_2d(np.asarray(x_re, dtype=np.int64))
    x_im = np.atleast_2d(np.asarray(x_im, dtype=np.int64))
    count = x_re.shape[1]

    # Form lagged products and energies, summed over antennas
    lag_re = np.stack([delayed(row, LAG) for row in x_re])
    lag_im = np.stack([delayed(row, LAG) for row in x_im])
    c_re = np.sum(x_re * lag_re + x_im * lag_im, axis=0)
    c_im = np.sum(x_im * lag_re - x_re * lag_im, axis=0)
    e = np.sum(x_re * x_re + x_im * x_im, axis=0)

    # Round and sum over the window
    p_re = moving_sum(round_shift(c_re, PRODUCT_SHIFT), WINDOW)
    p_im = moving_sum(round_shift(c_im, PRODUCT_SHIFT), WINDOW)
    rw = moving_sum(round_shift(e, PRODUCT_SHIFT), WINDOW)
    r = rw + delayed(rw, LAG)

    # Normalize and compare for the plateau
    shift = np.maximum(0, bit_length(r) - NORM_W)
    rn = r >> shift
    pn_re = p_re >> shift
    pn_im = p_im >> shift
    power = pn_re * pn_re + pn_im * pn_im
    plateau = power > ((settings.plateau_frac * rn * rn) >> 10)

    # Correlate each antenna against the short sequence, halves apart
    codes = np.asarray(short_coef)
    q_re = coef_value(codes[:, 0]).astype(np.int64)
    q_im = coef_value(codes[:, 1]).astype(np.int64)
    window_shift = np.maximum(0, bit_length(rw) - NORM_W)
    window_shift = window_shift + (window_shift & 1)
    f_shift = window_shift // 2 + 2
    energy = rw >> window_shift
    corr = np.zeros(count, dtype=np.int64)
    for antenna in range(x_re.shape[0]):
        for half in range(2):
            f_re = np.zeros(count, dtype=np.int64)
            f_im = np.zeros(count, dtype=np.int64)
            for k in range(half * HALF, (half + 1) * HALF):
                s_re = delayed(x_re[antenna], 63 - k) if k < 63 else x_re[antenna]
                s_im = delayed(x_im[antenna], 63 - k) if k < 63 else x_im[antenna]
                f_re += q_re[k] * s_re + q_im[k] * s_im
                f_im += q_re[k] * s_im - q_im[k] * s_re
            f_re >>= f_shift
            f_im >>= f_shift
            corr += f_re * f_re + f_im * f_im
    weight = settings.confirm_frac * coefficient_power(codes)
    confirm = corr > ((weight * energy) >> 9)

    return Trace(plateau=plateau, confirm=confirm, p_re=p_re, p_im=p_im, r=r, shift=shift)


def cordic_angle(x, y, in_w=CORDIC_IN_W, iterations=CORDIC_ITER):
    """Vectoring CORDIC angle in turns of 2^16, as the shared block computes it."""
    xy_guard = 4
    angle_guard = 6
    xy_w = in_w + 2 + xy_guard
    z_w = ANGLE_W + angle_guard
    atan = [int(np.floor(np.arctan(2.0 ** -i) / (2 * np.pi) * (1 << z_w) + 0.5)) for i in range(20)]
    z_mask = (1 << z_w) - 1
    quarter = 1 << (z_w - 2)
    wide_x = x << xy_guard
    wide_y = y << xy_guard
    if x >= 0:
        cx, cy, z = wide_x, wide_y, 0
    elif y >= 0:
        cx, cy, z = wide_y, -wide_x, quarter
    else:
        cx, cy, z = -wide_y, wide_x, (-quarter) & z_mask
    for i in range(iterations):
        if cy >= 0:
            cx, cy, z = cx + (cy >> i), cy - (cx >> i), (z + atan[i]) & z_mask
        else:
            cx, cy, z = cx - (cy >> i), cy + (cx >> i), (z - atan[i]) & z_mask
        cx = wrap(cx, xy_w)
        cy = wrap(cy, xy_w)
    angle = ((z >> angle_guard) + ((z >> (angle_guard - 1)) & 1)) & 0xFFFF
    return angle - 0x10000 if angle >= 0x8000 else angle


def wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def increment_of(angle):
    """Derotation step per sample from the lag-64 angle."""
    return wrap(-(angle << INCR_SHIFT), 32)


def run(x_re, x_im, short_coef, settings, arm=None, rearm=()):
    """Run the detector control over every sample and return the trace with its events.

    arm is a per-sample level (default always high); rearm is a set of sample
    indices at which a rearm strobe is seen before the sample is processed.
    """
    trace = metrics(x_re, x_im, short_coef, settings)
    count = len(trace.plateau)
    if arm is None:
        arm = np.ones(count, dtype=bool)
    rearm = set(rearm)
    hold = max(1, settings.plateau_hold)
    acc_len = max(1, settings.acc_len)

    state = IDLE
    run_len = 0
    since = 0
    acc_shift = 0
    acc_re = acc_im = 0
    confirmed = False
    fall_start = 0
    for n in range(count):
        sidx = n % SIDX_MOD
        plateau = bool(trace.plateau[n])

        # Apply the arm level and rearm strobe first
        if not arm[n]:
            state = IDLE
            continue
        if state == IDLE:
            state = SEARCH
            run_len = 0
        if n in rearm and state == DONE:
            state = SEARCH
            run_len = 0

        if state == SEARCH:
            run_len = run_len + 1 if plateau else 0
            if run_len >= hold:
                state = ACC
                since = 0
                acc_re = acc_im = 0
                confirmed = False
                acc_shift = max(0, int(trace.shift[n]) - (ACC_NORM_W - NORM_W))
                trace.events.append(Event("trigger", sidx))
        elif state == ACC:
            since += 1
            if not plateau:
                trace.events.append(Event("false", sidx))
                state = SEARCH
                run_len = 0
                continue
            confirmed = confirmed or bool(trace.confirm[n])
            acc_re += int(saturate(np.int64(trace.p_re[n]) >> acc_shift, ACC_TERM_W))
            acc_im += int(saturate(np.int64(trace.p_im[n]) >> acc_shift, ACC_TERM_W))
            if since >= acc_len:
                if not confirmed:
                    trace.events.append(Event("false", sidx))
                    state = SEARCH
                    run_len = 0
                    continue
                angle = cordic_angle(acc_re >> CORDIC_SHIFT, acc_im >> CORDIC_SHIFT)
                trace.events.append(Event("acq", sidx, (angle, increment_of(angle), acc_re, acc_im)))
                state = FALL
                run_len = 0
        elif state == FALL:
            since += 1
            if plateau:
                run_len = 0
            else:
                if run_len == 0:
                    fall_start = sidx
                run_len += 1
                if run_len >= hold:
                    trace.events.append(Event("fall", sidx, (fall_start,)))
                    state = DONE
                    continue
            if since >= settings.fall_timeout:
                trace.events.append(Event("false", sidx))
                state = SEARCH
                run_len = 0
    return trace
