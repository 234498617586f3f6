"""Derotator model."""

from dataclasses import dataclass, field

import numpy as np

from . import common
from .fixed import as_int, round_shift, saturate, wrap_unsigned

MOD32 = 1 << 32
SIDX_MOD = 1 << 16
PIDX_MOD = 1 << 15
WIN_MOD = 1 << 11
VER_MOD = 1 << 4
LATENCY = 13
SETTLE = 5
ACQ_LATENCY = 44
ORIGIN_PAIRS = 45
LAND_DISTANCE = 6
IDLE, CATCH, TRACK = range(3)


@dataclass
class Rotation:
    """Phase, increment and correction version of every sample from the acquisition on."""
    first: int
    phase: np.ndarray
    increment: np.ndarray
    version: np.ndarray


def phase_track(first, count, incr, changes=()):
    """Accumulate the 32-bit phase of samples first .. first + count - 1.

    changes lists (boundary, delta) pairs: from sample boundary on the
    increment is lowered by delta and the version advances by one. A delta
    carries the measured frequency error, so the derotator subtracts it.
    """
    increment = np.full(count, int(wrap_unsigned(incr, 32)), np.int64)
    version = np.zeros(count, np.int64)
    for boundary, delta in sorted(changes):
        offset = max(0, boundary - first)
        increment[offset:] = wrap_unsigned(increment[offset:] - delta, 32)
        version[offset:] = (version[offset:] + 1) % 16
    phase = np.cumsum(increment) % MOD32
    return Rotation(first=first, phase=phase, increment=increment, version=version)


def rotate(samples, phase):
    """Multiply samples by the sine table's (cos + j sin) of the top 16 phase bits."""
    cos, sin = common.sincos(as_int(phase) >> 16)
    x_re = as_int(np.real(samples))
    x_im = as_int(np.imag(samples))
    y_re = saturate(round_shift(x_re * cos - x_im * sin, 14), 12)[0]
    y_im = saturate(round_shift(x_re * sin + x_im * cos, 14), 12)[0]
    return y_re + 1j * y_im


def derotate(samples, first, incr, changes=()):
    """Derotate every antenna from sample first on; earlier samples keep phase zero.

    Returns the derotated samples and the Rotation record.
    """
    samples = np.atleast_2d(samples)
    count = samples.shape[1] - first
    track = phase_track(first, count, incr, changes)
    out = samples.astype(complex).copy()
    for row in range(samples.shape[0]):
        out[row, first:] = rotate(samples[row, first:], track.phase)
    return out, track


def derotate_origins(samples, origins, start=0):
    """Turn every antenna as the derotator does across acquisitions.

    origins lists (first sample, increment, changes) of each acquisition in
    order. Each is in effect from its first sample up to the next one's, so
    the samples ahead of an origin keep the previous acquisition's phase and
    increment, and the samples before the first origin keep phase zero.
    Samples before start are returned unturned.
    """
    samples = np.atleast_2d(samples)
    out = samples.astype(complex).copy()
    ends = [first for first, _, _ in origins[1:]] + [samples.shape[1]]
    for (first, incr, changes), end in zip(origins, ends):
        end = min(end, samples.shape[1])
        low = max(first, start)
        if end <= low:
            continue
        track = phase_track(first, end - first, incr, changes)
        for row in range(samples.shape[0]):
            out[row, low:end] = rotate(samples[row, low:end], track.phase[low - first:])
    return out


# Control rules shared with the transaction-level receiver

def acquisition_origin(acc_end):
    """Pair from which an acquisition turns the samples, a fixed distance after the accumulation end."""
    return (acc_end >> 1) + ORIGIN_PAIRS


def landing_window(measured):
    """Window at which a correction measured on a window lands."""
    return measured + LAND_DISTANCE


def lands_inside(landing, num_data):
    """A correction is kept only when its landing window starts inside the packet."""
    return landing <= num_data + 1


def boundary(plan_start, k, period, moved=0):
    """Sample of grid boundary k, not wrapped."""
    return plan_start + k * period + moved


def signed16(value):
    value %= SIDX_MOD
    return value - SIDX_MOD if value >= SIDX_MOD // 2 else value


# Cycle-level control

class ContractError(AssertionError):
    """The stimulus breaks a rule that the derotator's assertions check."""


@dataclass
class Cycle:
    """Derotator inputs presented in one cycle."""
    smp_valid: bool = False
    pidx: int = 0
    data: np.ndarray = None
    acq_valid: bool = False
    acq_incr: int = 0
    plan_valid: bool = False
    plan_start: int = 0
    plan_pkt: int = 0
    corr_valid: tuple = (False, False)
    corr_pkt: tuple = (0, 0)
    corr_delta: tuple = (0, 0)
    corr_win: tuple = (0, 0)
    slip_valid: bool = False
    slip_pkt: int = 0
    slip_late: bool = False
    slip_win: int = 0
    seq_abort: bool = False


@dataclass
class Segment:
    """One acquisition: origin pair, increment and landed changes (sample, delta)."""
    origin: int
    incr: int
    changes: list = field(default_factory=list)


@dataclass
class Pair:
    cycle: int
    pidx: int
    data: np.ndarray
    segment: int
    phase: tuple = None
    inc: tuple = None
    ver: tuple = None
    first: bool = False


@dataclass
class ControlResult:
    pairs: list = field(default_factory=list)
    segments: list = field(default_factory=list)
    applied: list = field(default_factory=list)
    accepted: list = field(default_factory=list)
    slips: list = field(default_factory=list)


@dataclass
class Grid:
    """Window grid of one packet: next boundary k and its sample b_k."""
    state: int = IDLE
    pkt: int = 0
    bound: int = 0
    k: int = 0
    last: int = 0
    period: int = 576


def control(cycles, contexts):
    """Run the derotator's control over every cycle.

    contexts[pkt] is (cp_long, num_data). Returns every pair taken with its
    acquisition, and the phase, increment and version of both its samples.
    applied lists (sample, new increment, version) per landing, accepted
    (cycle, port, landing window) per correction, slips (cycle, window,
    late) per slip taken.
    """
    result = ControlResult()
    count = len(cycles)
    grid = Grid()
    next_sample = 0
    next_pidx = None
    pending = []
    slip_wait = None
    armed = None
    segment = None
    incr_now = 0

    def acq_at(c):
        return 0 <= c < count and cycles[c].acq_valid

    for p in range(count):
        cur = cycles[p]
        running = grid.state != IDLE
        acq_near = acq_at(p) or acq_at(p + 1)

        # Accept the corrections of this cycle
        for port in range(2):
            if not cur.corr_valid[port]:
                continue
            land = landing_window(cur.corr_win[port]) % WIN_MOD
            if (running and cur.corr_pkt[port] == grid.pkt and not acq_near and not cur.seq_abort
                    and land < grid.last):
                if pending and pending[0][2] != land:
                    raise ContractError(f"cycle {p}: corrections for windows {pending[0][2]} and {land} pending")
                if grid.state == TRACK and land < grid.k:
                    raise ContractError(f"cycle {p}: correction for window {land}, grid at {grid.k}")
                pending.append((p, cur.corr_delta[port], land))
                result.accepted.append((p, port, land))

        # Take the slip of this cycle
        slip_take = (cur.slip_valid and running and cur.slip_pkt == grid.pkt and not cur.plan_valid
                     and not acq_near and not cur.seq_abort)
        if slip_take:
            if slip_wait is not None or cur.slip_win < grid.k:
                raise ContractError(f"cycle {p}: slip for window {cur.slip_win}, grid at {grid.k}")
            result.slips.append((p, cur.slip_win, cur.slip_late))

        # Find whether this cycle passes the next boundary
        position = ((cur.pidx + 1) * 2) % SIDX_MOD if cur.smp_valid else next_sample
        in_pair = cur.smp_valid and cur.pidx == (grid.bound >> 1)
        step = False
        hit = False
        if grid.state == TRACK:
            step = in_pair
            if in_pair and pending and pending[0][2] == grid.k and not cur.seq_abort:
                if any(c > p - SETTLE for c, _, _ in pending):
                    raise ContractError(f"cycle {p}: window {grid.k} starts before its correction settled")
                hit = True
        elif grid.state == CATCH:
            step = signed16(grid.bound - position) < 0
        if slip_take and cur.slip_win == grid.k and step:
            raise ContractError(f"cycle {p}: slip for window {grid.k} in the cycle that passes it")

        # Take the pair, starting an acquisition at its origin
        if cur.smp_valid:
            first = armed is not None and cur.pidx == armed[0]
            if first:
                segment = Segment(origin=armed[0], incr=armed[1])
                result.segments.append(segment)
                incr_now = armed[1]
                armed = None
            if segment is None:
                segment = Segment(origin=cur.pidx, incr=0)
                result.segments.append(segment)
            result.pairs.append(Pair(cycle=p, pidx=cur.pidx, data=cur.data,
                                     segment=len(result.segments) - 1, first=first))

            # Land the pending sum at the first sample of its window
            if hit:
                delta = sum(d for _, d, _ in pending)
                segment.changes.append((grid.bound % SIDX_MOD, delta))
                incr_now = (incr_now - delta) % MOD32
                result.applied.append((grid.bound % SIDX_MOD, incr_now, len(segment.changes) % VER_MOD))
                pending = []
            next_sample = position
            next_pidx = (cur.pidx + 1) % PIDX_MOD

        # Slip that moves the boundary after this one
        slip_now = slip_take and cur.slip_win == grid.k and not step
        slip_due = None
        if slip_take and cur.slip_win == grid.k + 1:
            slip_due = cur.slip_late
        elif slip_wait is not None and slip_wait[0] == grid.k + 1:
            slip_due = slip_wait[1]

        # Update the grid at the end of the cycle
        if cur.acq_valid:
            grid.state = IDLE
            pending = []
            slip_wait = None

            # Place the origin 45 pairs after the pair presented 44 cycles earlier
            gaps = sum(1 for c in range(max(0, p - ACQ_LATENCY + 1), p + 1) if not cycles[c].smp_valid)
            origin = ((next_pidx or 0) + gaps) % PIDX_MOD
            if p >= ACQ_LATENCY and cycles[p - ACQ_LATENCY].smp_valid:
                assert origin == acquisition_origin(2 * cycles[p - ACQ_LATENCY].pidx) % PIDX_MOD
            armed = (origin, cur.acq_incr % MOD32)
        elif cur.seq_abort:
            # Drop the packet's corrections and slips but keep the increment and a held acquisition
            grid.state = IDLE
            pending = []
            slip_wait = None
        elif cur.plan_valid:
            cp_long, num_data = contexts[cur.plan_pkt]
            grid = Grid(state=CATCH, pkt=cur.plan_pkt, bound=cur.plan_start % SIDX_MOD, k=0,
                        last=num_data + 2, period=640 if cp_long else 576)
            slip_wait = None
        else:
            if step and slip_due is not None:
                slip_wait = None
            if slip_take and not slip_now and not (step and cur.slip_win == grid.k + 1):
                slip_wait = (cur.slip_win, cur.slip_late)
            if step:
                moved = 0 if slip_due is None else 1 if slip_due else -1
                grid.bound = boundary(grid.bound, 1, grid.period, moved) % SIDX_MOD
                if grid.k == grid.last:
                    grid.state = IDLE
                    pending = []
                grid.k += 1
            else:
                if slip_now:
                    grid.bound = (grid.bound + (1 if cur.slip_late else -1)) % SIDX_MOD
                if grid.state == CATCH:
                    grid.state = TRACK
    _fill_phases(result)
    return result


def _fill_phases(result):
    """Phase, increment and version of every pair from the phase track of its acquisition."""
    by_segment = {}
    for pair in result.pairs:
        by_segment.setdefault(pair.segment, []).append(pair)
    for index, pairs in by_segment.items():
        segment = result.segments[index]
        first = 2 * segment.origin
        changes = [(first + (sidx - first) % SIDX_MOD, delta) for sidx, delta in segment.changes]
        track = phase_track(first, 2 * len(pairs), segment.incr, changes)
        for n, pair in enumerate(pairs):
            assert pair.pidx == (segment.origin + n) % PIDX_MOD, "pairs of an acquisition are not contiguous"
            pair.phase = tuple(int(v) for v in track.phase[2 * n:2 * n + 2])
            pair.inc = tuple(int(v) for v in track.increment[2 * n:2 * n + 2])
            pair.ver = tuple(int(v) for v in track.version[2 * n:2 * n + 2])


def control_output(result):
    """Derotated samples of every pair taken, one row per antenna."""
    rows = []
    for pair in result.pairs:
        out = np.zeros(pair.data.shape, complex)
        for a in range(pair.data.shape[0]):
            out[a] = rotate(pair.data[a], np.array(pair.phase, np.int64))
        rows.append(out)
    return rows
