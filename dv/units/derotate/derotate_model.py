"""Cycle model of the derotator's documented arithmetic and control."""

from dataclasses import dataclass, field

import numpy as np

NCO_MOD = 1 << 32
SIDX_MOD = 1 << 16
VER_MOD = 1 << 4
LATENCY = 13
SETTLE = 5
IDLE, CATCH, TRACK = range(3)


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


@dataclass
class Pair:
    cycle: int
    pidx: int
    phase: tuple
    inc: tuple
    ver: tuple
    data: np.ndarray
    first: bool = False


@dataclass
class Result:
    pairs: list = field(default_factory=list)
    applied: list = field(default_factory=list)   # (sample index, new increment, version)
    accepted: list = field(default_factory=list)  # (cycle, port)


def sine_table():
    k = np.arange(129)
    return np.floor((1 << 14) * np.sin(np.pi * k / 256) + 0.5).astype(np.int64)


TABLE = sine_table()


def sincos(phase16):
    """Cosine and sine of a 16-bit phase by the shared quarter-wave table."""
    quadrant = phase16 >> 14
    index = (phase16 >> 7) & 127
    frac = phase16 & 127
    sin_base = TABLE[index]
    sin_diff = TABLE[index + 1] - TABLE[index]
    cos_base = TABLE[128 - index]
    cos_diff = TABLE[127 - index] - TABLE[128 - index]
    sin_value = sin_base + ((sin_diff * frac + 64) >> 7)
    cos_value = cos_base + ((cos_diff * frac + 64) >> 7)
    if quadrant == 0:
        return cos_value, sin_value
    if quadrant == 1:
        return -sin_value, cos_value
    if quadrant == 2:
        return -cos_value, -sin_value
    return sin_value, -cos_value


def rotate(sample, phase):
    """Rotate one complex integer sample by a 32-bit phase, rounded and saturated."""
    cos_value, sin_value = sincos(phase >> 16)
    re = int(sample.real)
    im = int(sample.imag)
    p_re = re * cos_value - im * sin_value
    p_im = re * sin_value + im * cos_value
    out_re = min(2047, max(-2048, (p_re + (1 << 13)) >> 14))
    out_im = min(2047, max(-2048, (p_im + (1 << 13)) >> 14))
    return complex(out_re, out_im)


def signed16(value):
    value %= SIDX_MOD
    return value - SIDX_MOD if value >= SIDX_MOD // 2 else value


def run(cycles, contexts):
    """Run the control over every cycle; contexts[pkt] = (cp_long, num_data)."""
    result = Result()
    count = len(cycles)
    inc = 0
    ver = 0
    phase = 0
    restart = False
    pending = []          # (cycle presented, delta)
    grid = IDLE
    bound = 0
    bound_k = 0
    last_k = 0
    period = 576
    grid_pkt = 0
    next_pos = 0

    def acq_at(c):
        return 0 <= c < count and cycles[c].acq_valid

    for y in range(1, count + 1):
        p = y - 1
        cur = cycles[p]

        # Accept the corrections presented in cycle p
        for port in range(2):
            if not cur.corr_valid[port]:
                continue
            if grid != IDLE and cur.corr_pkt[port] == grid_pkt and not acq_at(p) and not acq_at(p + 1):
                pending.append((p, cur.corr_delta[port]))
                result.accepted.append((p, port))

        # Find the boundary of this cycle
        position = ((cur.pidx + 1) * 2) % SIDX_MOD if cur.smp_valid else next_pos
        in_pair = cur.smp_valid and cur.pidx == (bound >> 1)
        step_bound = False
        hit = False
        if grid == TRACK:
            step_bound = in_pair
            if in_pair:
                ready = [c for c, _ in pending if c <= p - SETTLE]
                blocked = [c for c, _ in pending if p - SETTLE < c <= p - 1]
                hit = bool(ready) and not blocked
        elif grid == CATCH:
            step_bound = signed16(bound - position) < 0

        # Form the increments and versions of the pair
        new_inc = inc
        if hit:
            applied = [d for c, d in pending if c <= p - SETTLE]
            new_inc = (inc - sum(applied)) % NCO_MOD
        if cur.smp_valid:
            odd = bound & 1
            if not hit:
                incs, vers = (inc, inc), (ver, ver)
            elif odd:
                incs, vers = (inc, new_inc), (ver, (ver + 1) % VER_MOD)
            else:
                incs, vers = (new_inc, new_inc), ((ver + 1) % VER_MOD,) * 2
            first = restart
            base = 0 if restart else phase
            restart = False
            phase0 = (base + incs[0]) % NCO_MOD
            phase1 = (phase0 + incs[1]) % NCO_MOD
            phase = phase1
            result.pairs.append(Pair(p, cur.pidx, (phase0, phase1), incs, vers, cur.data, first))
            if hit:
                result.applied.append((bound, new_inc, (ver + 1) % VER_MOD))
            next_pos = position

        # Update the state at the end of the cycle
        if hit and not cur.acq_valid:
            inc = new_inc
            ver = (ver + 1) % VER_MOD
            pending = [(c, d) for c, d in pending if c >= p]
        if cur.acq_valid:
            inc = cur.acq_incr % NCO_MOD
            ver = 0
            pending = []
            restart = True
            grid = IDLE
        elif cur.plan_valid:
            plan = cur
            grid = CATCH
            bound = plan.plan_start % SIDX_MOD
            bound_k = 0
            cp_long, num_data = contexts[plan.plan_pkt]
            last_k = num_data + 2
            period = 640 if cp_long else 576
            grid_pkt = plan.plan_pkt
        elif step_bound:
            bound = (bound + period) % SIDX_MOD
            if bound_k == last_k:
                grid = IDLE
                pending = []
            bound_k += 1
        elif grid == CATCH:
            grid = TRACK
    return result


def expected_output(result):
    """Derotated samples of every pair, antenna rows."""
    rows = []
    for pair in result.pairs:
        out = np.zeros(pair.data.shape, complex)
        for a in range(pair.data.shape[0]):
            for j in range(2):
                out[a, j] = rotate(pair.data[a, j], pair.phase[j])
        rows.append(out)
    return rows
