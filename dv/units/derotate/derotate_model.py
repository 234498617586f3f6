"""Derotator control: acquisition origin, window grid, slips and correction landing.

The phase arithmetic and the rotation come from the reference model's
derotator stage. This file keeps only the control that decides where each
acquisition starts and where each correction lands, which the reference
model has no callable stage for.
"""

from dataclasses import dataclass, field

import numpy as np

from ck_model import derotate
from ck_model.rx import LANDING_WINDOWS, ORIGIN_PAIRS, landing_window

NCO_MOD = 1 << 32
SIDX_MOD = 1 << 16
PIDX_MOD = 1 << 15
VER_MOD = 1 << 4
LATENCY = 13
SETTLE = 5
ACQ_LATENCY = 44
LAND_DISTANCE = LANDING_WINDOWS
IDLE, CATCH, TRACK = range(3)


class ContractError(AssertionError):
    """The stimulus breaks a rule that the derotator's assertions check."""


@dataclass
class Cycle:
    """Inputs presented in one cycle."""
    smp_valid: bool = False
    pidx: int = 0
    data: np.ndarray = None          # complex ints, shape (antennas, 2)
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


@dataclass
class Segment:
    """One acquisition: its origin pair, increment and landed changes (sample, delta)."""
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
class Result:
    pairs: list = field(default_factory=list)
    segments: list = field(default_factory=list)
    applied: list = field(default_factory=list)   # (sample index, new increment, version)
    accepted: list = field(default_factory=list)  # (cycle, port, landing window)
    slips: list = field(default_factory=list)     # (cycle, window, late)


def signed16(value):
    value %= SIDX_MOD
    return value - SIDX_MOD if value >= SIDX_MOD // 2 else value


def run(cycles, contexts):
    """Run the control over every cycle; contexts[pkt] = (cp_long, num_data)."""
    result = Result()
    count = len(cycles)
    grid = IDLE
    bound = 0
    bound_k = 0
    last_k = 0
    period = 576
    grid_pkt = 0
    next_pos = 0
    next_pidx = None
    pending = []          # (cycle presented, delta, landing window)
    slip_wait = None      # (window, late)
    armed = None          # (origin pair, increment)
    segment = None
    incr_now = 0

    def acq_at(c):
        return 0 <= c < count and cycles[c].acq_valid

    for p in range(count):
        cur = cycles[p]

        # Accept the corrections presented in cycle p
        for port in range(2):
            if not cur.corr_valid[port]:
                continue
            land = landing_window(cur.corr_win[port])
            if (grid != IDLE and cur.corr_pkt[port] == grid_pkt and not acq_at(p) and not acq_at(p + 1)
                    and land < last_k):
                if pending and pending[0][2] != land:
                    raise ContractError(f"cycle {p}: corrections for windows {pending[0][2]} and {land} pending")
                if grid == TRACK and land < bound_k:
                    raise ContractError(f"cycle {p}: correction for window {land}, grid at {bound_k}")
                pending.append((p, cur.corr_delta[port], land))
                result.accepted.append((p, port, land))

        # Take the slip presented in cycle p
        slip_take = (cur.slip_valid and grid != IDLE and cur.slip_pkt == grid_pkt and not acq_at(p)
                     and not cur.plan_valid and not acq_at(p + 1))
        if slip_take:
            if slip_wait is not None or cur.slip_win < bound_k:
                raise ContractError(f"cycle {p}: slip for window {cur.slip_win}, grid at {bound_k}")
            result.slips.append((p, cur.slip_win, cur.slip_late))

        # Find the boundary of this cycle
        position = ((cur.pidx + 1) * 2) % SIDX_MOD if cur.smp_valid else next_pos
        in_pair = cur.smp_valid and cur.pidx == (bound >> 1)
        step_bound = False
        hit = False
        if grid == TRACK:
            step_bound = in_pair
            if in_pair and pending and pending[0][2] == bound_k:
                if any(c > p - SETTLE for c, _, _ in pending):
                    raise ContractError(f"cycle {p}: window {bound_k} starts before its correction settled")
                hit = True
        elif grid == CATCH:
            step_bound = signed16(bound - position) < 0
        if slip_take and cur.slip_win == bound_k and step_bound:
            raise ContractError(f"cycle {p}: slip for window {bound_k} in the cycle that passes it")

        # Start an acquisition at its origin pair
        if cur.smp_valid:
            if armed is not None and cur.pidx == armed[0]:
                segment = Segment(origin=armed[0], incr=armed[1])
                result.segments.append(segment)
                incr_now = armed[1]
                armed = None
                first = True
            else:
                first = False
            if segment is None:
                segment = Segment(origin=cur.pidx, incr=0)
                result.segments.append(segment)
            pair = Pair(cycle=p, pidx=cur.pidx, data=cur.data, segment=len(result.segments) - 1,
                        first=first)
            result.pairs.append(pair)
            if hit:
                delta = sum(d for _, d, _ in pending)
                segment.changes.append((bound % SIDX_MOD, delta))
                incr_now = (incr_now - delta) % NCO_MOD
                result.applied.append((bound % SIDX_MOD, incr_now, len(segment.changes) % VER_MOD))
                pending = []
            next_pos = position
            next_pidx = (cur.pidx + 1) % PIDX_MOD

        # Update the grid at the end of the cycle
        slip_now = slip_take and cur.slip_win == bound_k and not step_bound
        slip_due = None
        if slip_take and cur.slip_win == bound_k + 1:
            slip_due = cur.slip_late
        elif slip_wait is not None and slip_wait[0] == bound_k + 1:
            slip_due = slip_wait[1]
        if cur.acq_valid:
            grid = IDLE
            pending = []
            slip_wait = None

            # Place the origin 45 pairs after the pair presented ACQ_LATENCY cycles earlier
            gaps = sum(1 for c in range(max(0, p - ACQ_LATENCY + 1), p + 1) if not cycles[c].smp_valid)
            origin = ((next_pidx or 0) + gaps) % PIDX_MOD
            if p >= ACQ_LATENCY and cycles[p - ACQ_LATENCY].smp_valid:
                assert origin == (cycles[p - ACQ_LATENCY].pidx + ORIGIN_PAIRS) % PIDX_MOD
            armed = (origin, cur.acq_incr % NCO_MOD)
        elif cur.plan_valid:
            grid = CATCH
            bound = cur.plan_start % SIDX_MOD
            bound_k = 0
            cp_long, num_data = contexts[cur.plan_pkt]
            last_k = num_data + 2
            period = 640 if cp_long else 576
            grid_pkt = cur.plan_pkt
            slip_wait = None
        else:
            if step_bound and slip_due is not None:
                slip_wait = None
            if slip_take and not slip_now and not (step_bound and cur.slip_win == bound_k + 1):
                slip_wait = (cur.slip_win, cur.slip_late)
            if step_bound:
                step = period + (0 if slip_due is None else 1 if slip_due else -1)
                bound = (bound + step) % SIDX_MOD
                if bound_k == last_k:
                    grid = IDLE
                    pending = []
                bound_k += 1
            else:
                if slip_now:
                    bound = (bound + (1 if cur.slip_late else -1)) % SIDX_MOD
                if grid == CATCH:
                    grid = TRACK
    _fill_phases(result)
    return result


def _fill_phases(result):
    """Phase, increment and version of every pair from the reference model's phase track."""
    by_segment = {}
    for pair in result.pairs:
        by_segment.setdefault(pair.segment, []).append(pair)
    for index, pairs in by_segment.items():
        segment = result.segments[index]
        first = 2 * segment.origin
        count = 2 * len(pairs)
        changes = [(first + (sidx - first) % SIDX_MOD, delta) for sidx, delta in segment.changes]
        track = derotate.phase_track(first, count, segment.incr, changes)
        for n, pair in enumerate(pairs):
            assert pair.pidx == (segment.origin + n) % PIDX_MOD, "pairs of a segment are not contiguous"
            pair.phase = tuple(int(v) for v in track.phase[2 * n:2 * n + 2])
            pair.inc = tuple(int(v) for v in track.increment[2 * n:2 * n + 2])
            pair.ver = tuple(int(v) for v in track.version[2 * n:2 * n + 2])


def expected_output(result):
    """Derotated samples of every pair, antenna rows, by the reference model's rotation."""
    rows = []
    for pair in result.pairs:
        out = np.zeros(pair.data.shape, complex)
        for a in range(pair.data.shape[0]):
            out[a] = derotate.rotate(pair.data[a], np.array(pair.phase, np.int64))
        rows.append(out)
    return rows
