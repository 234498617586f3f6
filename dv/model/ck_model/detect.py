"""Packet detector and coarse sync model."""

from dataclasses import dataclass, field

import numpy as np

from . import common
from .air import coef_value
from .fixed import as_int, floor_shift, round_shift, saturate, wrap

LAG = 64
ACC_W = 29
NORM_W = 11
TERM_W = 18
CORDIC_IN_W = 20
CORDIC_ITER = 16
CORDIC_SHIFT = 9
INCR_SHIFT = 10


@dataclass
class DetectSettings:
    plateau_frac: int = 128
    plateau_hold: int = 32
    acc_len: int = 512
    confirm_frac: int = 64
    fall_timeout: int = 1152


def bitlen(values):
    """Number of bits up to the highest one of non-negative integers."""
    values = as_int(values)
    out = np.zeros(values.shape, np.int64)
    for bit in range(64):
        out = np.where(values >> bit != 0, bit + 1, out)
    return out


def _running_sum(values, length):
    cumulative = np.concatenate([np.zeros((1,) + values.shape[1:], np.int64), np.cumsum(values, axis=0)])
    index = np.arange(1, len(values) + 1)
    return cumulative[index] - cumulative[np.maximum(index - length, 0)]


def _delayed(values, lag):
    out = np.zeros_like(values)
    out[lag:] = values[:len(values) - lag]
    return out


@dataclass
class Metrics:
    """Per-sample detector quantities, indexed by sample number since reset."""
    p_re: np.ndarray
    p_im: np.ndarray
    r_window: np.ndarray
    r_both: np.ndarray
    plateau: np.ndarray
    confirm: np.ndarray
    block_shift: np.ndarray
    confirm_power: np.ndarray = None
    confirm_energy: np.ndarray = None
    coef_energy: int = 0


def metrics(samples, short_coef, settings):
    """Compute P, R, the plateau flags and the confirm flags for every sample.

    samples has one row per antenna and holds every sample since reset.
    """
    x_re = np.atleast_2d(as_int(samples.real))
    x_im = np.atleast_2d(as_int(samples.imag))
    old_re = np.array([_delayed(row, LAG) for row in x_re])
    old_im = np.array([_delayed(row, LAG) for row in x_im])

    # Form the lag product and energy, rounded after the antenna sum
    c_re = round_shift(np.sum(x_re * old_re + x_im * old_im, axis=0), 4)
    c_im = round_shift(np.sum(x_im * old_re - x_re * old_im, axis=0), 4)
    e = round_shift(np.sum(x_re ** 2 + x_im ** 2, axis=0), 4)

    # Keep the running sums
    p_re = _running_sum(c_re, LAG)
    p_im = _running_sum(c_im, LAG)
    r_window = _running_sum(e, LAG)
    r_both = r_window + _delayed(r_window, LAG)

    # Decide the plateau on a shared block shift
    s = np.maximum(0, bitlen(r_both) - NORM_W)
    rn = r_both >> s
    pn_re = p_re >> s
    pn_im = p_im >> s
    plateau = pn_re ** 2 + pn_im ** 2 > (settings.plateau_frac * rn ** 2) >> 10

    # Correlate each antenna with the short sequence in two halves
    codes = np.asarray(short_coef)
    q = coef_value(codes[:, 0]) + 1j * coef_value(codes[:, 1])
    q_re = as_int(q.real)
    q_im = as_int(q.imag)
    v = np.maximum(0, bitlen(r_window) - NORM_W)
    v = v + (v & 1)
    energy = r_window >> v
    g_shift = v // 2 + 2
    power = np.zeros(len(e), np.int64)
    for row_re, row_im in zip(x_re, x_im):
        padded_re = np.concatenate([np.zeros(LAG - 1, np.int64), row_re])
        padded_im = np.concatenate([np.zeros(LAG - 1, np.int64), row_im])
        windows_re = np.lib.stride_tricks.sliding_window_view(padded_re, LAG)
        windows_im = np.lib.stride_tricks.sliding_window_view(padded_im, LAG)
        for half in (slice(0, 32), slice(32, 64)):
            f_re = windows_re[:, half] @ q_re[half] + windows_im[:, half] @ q_im[half]
            f_im = windows_im[:, half] @ q_re[half] - windows_re[:, half] @ q_im[half]
            power += (f_re >> g_shift) ** 2 + (f_im >> g_shift) ** 2
    q_energy = int(np.sum(q_re ** 2 + q_im ** 2))
    confirm = power > (settings.confirm_frac * q_energy * energy) >> 9

    return Metrics(p_re=p_re, p_im=p_im, r_window=r_window, r_both=r_both,
                   plateau=plateau, confirm=confirm, block_shift=s,
                   confirm_power=power, confirm_energy=energy, coef_energy=q_energy)


@dataclass
class DetectEvent:
    """A strobe. sample is the trigger, false-trigger or accumulation-end sample,
    or for fall_valid the first sample of the fall (fall_sidx). strobe is the
    sample whose decision raises it, and value holds (acq_angle, acq_incr) of
    acq_valid."""
    kind: str
    sample: int
    strobe: int = None
    value: tuple = ()

    def __post_init__(self):
        if self.strobe is None:
            self.strobe = self.sample


@dataclass
class Acquisition:
    """One successful acquisition: trigger, coarse estimate and plateau fall."""
    trigger: int
    acc_end: int
    acc_re: int
    acc_im: int
    angle: int
    incr: int
    fall: int


@dataclass
class DetectResult:
    events: list = field(default_factory=list)
    acquisitions: list = field(default_factory=list)

    @property
    def acquisition(self):
        """The first acquisition that reached its plateau fall."""
        return self.acquisitions[0] if self.acquisitions else None


def coarse_angle(x, y):
    return common.cordic_angle(x, y, CORDIC_IN_W, CORDIC_ITER)


def _count_settings(settings, changes, count):
    """Hold, length and timeout in force for a count that starts at each sample.

    changes lists (sample, settings) pairs: counts that start at that sample or
    later take the new plateau_hold, acc_len and fall_timeout.
    """
    hold = np.full(count, max(1, settings.plateau_hold), np.int64)
    length = np.full(count, max(1, settings.acc_len), np.int64)
    timeout = np.full(count, settings.fall_timeout, np.int64)
    for sample, new in sorted(changes, key=lambda change: change[0]):
        hold[sample:] = max(1, new.plateau_hold)
        length[sample:] = max(1, new.acc_len)
        timeout[sample:] = new.fall_timeout
    return hold, length, timeout


def _first_run(flags, start, load, hold, stop):
    """First run of flags from start, before stop, that reaches its own hold.

    A run starts at start with the hold of sample load, and again after every
    sample without the flag with the hold of that sample. Returns the sample
    that completes the run and the run's first sample, or None.
    """
    window = np.asarray(flags[start:stop], bool)
    index = np.arange(start, start + len(window))
    last_clear = np.maximum.accumulate(np.where(window, start - 1, index))
    loaded = np.where(last_clear < start, load, last_clear)
    hits = np.flatnonzero(window & (index - last_clear >= hold[loaded]))
    if not len(hits):
        return None
    end = start + int(hits[0])
    return end, int(last_clear[hits[0]]) + 1


def _next(indexes, n, count):
    """First of the sorted indexes at or after n, count when there is none."""
    position = np.searchsorted(indexes, n)
    return int(indexes[position]) if position < len(indexes) else count


def run(samples, short_coef, settings, arm=None, rearm=(), start=0, angle_of=None, met=None,
        changes=()):
    """Run the detector control over every sample, following the states of its section.

    arm is the arm level seen before each sample (high where None), rearm the
    samples before which a rearm strobe is seen, and the detector is idle
    before sample start. changes lists (sample, settings) pairs, and a count
    takes the plateau_hold, acc_len and fall_timeout in force at the sample
    that starts it. Returns every strobe in order and every acquisition that
    reached its plateau fall. angle_of turns the shifted accumulator into
    acq_angle and defaults to the detector's CORDIC.
    """
    met = met if met is not None else metrics(samples, short_coef, settings)
    angle_of = angle_of or coarse_angle
    count = len(met.plateau)
    hold, length, timeout_of = _count_settings(settings, changes, count)
    armed = np.ones(count, bool) if arm is None else np.asarray(arm, bool)[:count].copy()
    armed[:start] = False
    low = np.flatnonzero(~armed)
    high = np.flatnonzero(armed)
    strobes = np.array(sorted(rearm), np.int64)
    result = DetectResult()
    n = _next(high, 0, count)
    load = n

    while n < count:
        # Search for a run of plateau samples until the arm level drops
        stop = _next(low, n, count)
        found = _first_run(met.plateau, n, load, hold, stop)
        if found is None:
            n = _next(high, stop, count)
            load = n
            continue
        trigger = found[0]
        result.events.append(DetectEvent("agc_freeze", trigger))

        # Accumulate while the plateau holds
        acc_end = trigger + int(length[trigger])
        taken = met.plateau[trigger + 1:min(acc_end + 1, stop)]
        broken = np.flatnonzero(~taken)
        if len(broken):
            failure = trigger + 1 + int(broken[0])
            result.events.append(DetectEvent("false_trig", failure))
            n = failure + 1
            load = failure
            continue
        if acc_end >= stop:
            n = _next(high, stop, count)
            load = n
            continue
        span = slice(trigger + 1, acc_end + 1)
        if not met.confirm[span].any():
            result.events.append(DetectEvent("false_trig", acc_end))
            n = acc_end + 1
            load = acc_end
            continue
        a = max(0, int(met.block_shift[trigger]) - 4)
        acc_re = int(wrap(np.sum(saturate(floor_shift(met.p_re[span], a), TERM_W)[0]), ACC_W))
        acc_im = int(wrap(np.sum(saturate(floor_shift(met.p_im[span], a), TERM_W)[0]), ACC_W))
        angle = angle_of(acc_re >> CORDIC_SHIFT, acc_im >> CORDIC_SHIFT)
        incr = int(wrap(-(angle << INCR_SHIFT), 32))
        result.events.append(DetectEvent("acq_valid", acc_end, value=(angle, incr)))

        # Wait for the plateau to fall, the timeout or the arm level to drop
        timeout = max(trigger + int(timeout_of[trigger]), acc_end + 1)
        found = _first_run(~met.plateau, acc_end + 1, acc_end, hold, stop)
        if found is None or found[0] > timeout:
            if timeout >= stop:
                n = _next(high, stop, count)
                load = n
                continue
            result.events.append(DetectEvent("false_trig", timeout))
            n = timeout + 1
            load = timeout
            continue
        fall_end, fall = found
        result.events.append(DetectEvent("fall_valid", fall, strobe=fall_end))
        result.acquisitions.append(Acquisition(trigger=trigger, acc_end=acc_end, acc_re=acc_re,
                                               acc_im=acc_im, angle=angle, incr=incr, fall=fall))

        # Stay done until a rearm strobe or the arm level drops
        again = _next(strobes, fall_end + 1, count)
        n = again if again < stop else _next(high, stop, count)
        load = n

    return result


def detect(samples, short_coef, settings, start=0, angle_of=None, met=None):
    """Search from sample start for one acquisition.

    Returns the strobes up to the first plateau fall and that acquisition.
    """
    return run(samples, short_coef, settings, start=start, angle_of=angle_of, met=met)
