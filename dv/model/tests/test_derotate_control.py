"""Derotator control stage."""

import numpy as np
import pytest

from ck_model import derotate

MOD32 = 1 << 32


def stream(count, valid=None):
    """Pairs numbered from 0, one per valid cycle, with random data on one antenna."""
    rng = np.random.default_rng(3)
    cycles = []
    pidx = 0
    for cycle in range(count):
        item = derotate.Cycle(data=np.zeros((1, 2), complex))
        if valid is None or valid[cycle]:
            parts = rng.integers(-2048, 2048, size=(1, 2, 2))
            item.smp_valid = True
            item.pidx = pidx
            item.data = parts[..., 0] + 1j * parts[..., 1]
            pidx += 1
        cycles.append(item)
    return cycles


def cycle_of_pair(cycles, pidx):
    return next(c for c, item in enumerate(cycles) if item.smp_valid and item.pidx == pidx)


def acquire(cycles, at, incr):
    cycles[at].acq_valid = True
    cycles[at].acq_incr = incr


def plan(cycles, at, start, pkt=0):
    cycles[at].plan_valid = True
    cycles[at].plan_start = start
    cycles[at].plan_pkt = pkt


def correct(item, port, delta, landing, pkt=0):
    valid, pkts, deltas, wins = (list(field) for field in
                                 (item.corr_valid, item.corr_pkt, item.corr_delta, item.corr_win))
    valid[port], pkts[port], deltas[port] = True, pkt, delta
    wins[port] = landing - derotate.LAND_DISTANCE
    item.corr_valid, item.corr_pkt, item.corr_delta, item.corr_win = (tuple(valid), tuple(pkts),
                                                                      tuple(deltas), tuple(wins))


def test_origin_lies_45_pairs_after_the_accumulation_pair():
    cycles = stream(400)
    acquire(cycles, 100, 1_000_000)
    result = derotate.control(cycles, [(0, 4), (0, 4)])
    origin = result.segments[-1].origin
    print(f"acquisition in cycle 100, origin pair {origin}")
    assert origin == derotate.acquisition_origin(2 * cycles[100 - derotate.ACQ_LATENCY].pidx)
    first = next(pair for pair in result.pairs if pair.first)
    assert first.pidx == origin and first.phase[0] == 1_000_000 and first.ver == (0, 0)


@pytest.mark.parametrize("start", [401, 400])
def test_correction_lands_at_the_sixth_window_after_its_own(start):
    cycles = stream(4200)
    acquire(cycles, 60, 3_000_000)
    plan(cycles, 600, start)
    landing = 6
    correct(cycles[640], 0, 1000, landing)
    correct(cycles[640], 1, 234, landing)
    result = derotate.control(cycles, [(0, 8), (0, 8)])
    boundary = derotate.boundary(start, landing, 576)
    print(f"applied {result.applied}, accepted {result.accepted}")
    assert result.applied == [(boundary, (3_000_000 - 1234) % MOD32, 1)]
    for pair in result.pairs:
        for j in range(2):
            sample = 2 * pair.pidx + j
            if sample >= 2 * result.segments[-1].origin:
                assert pair.ver[j] == int(sample >= boundary)
                assert pair.inc[j] == (3_000_000 - 1234 * (sample >= boundary)) % MOD32


def test_stale_corrections_are_discarded():
    cycles = stream(3000)
    acquire(cycles, 60, 3_000_000)
    correct(cycles[200], 0, 5, 6)
    plan(cycles, 600, 300)
    correct(cycles[620], 0, 5, 6, pkt=1)
    correct(cycles[630], 0, 5, 6)
    correct(cycles[640], 1, 5, 7)
    correct(cycles[700], 0, 5, 6)
    acquire(cycles, 701, 1)
    result = derotate.control(cycles, [(0, 5), (0, 5)])
    print(f"accepted {result.accepted}, applied {result.applied}")
    assert result.accepted == [(630, 0, 6)]
    assert result.applied == []


def test_slips_move_the_landing_boundary():
    valid = [int(c % 5 != 3) for c in range(6000)]
    cycles = stream(6000, valid)
    acquire(cycles, 60, -2_000_000)
    plan(cycles, 700, 101, pkt=1)
    cycles[720].slip_valid = True
    cycles[720].slip_pkt = 1
    cycles[720].slip_late = True
    cycles[720].slip_win = 5
    correct(cycles[730], 1, -77, 7, pkt=1)
    result = derotate.control(cycles, [(0, 3), (1, 6)])
    print(f"slips {result.slips}, applied {result.applied}")
    assert result.slips == [(720, 5, True)]
    assert result.applied == [(derotate.boundary(101, 7, 640, 1), (-2_000_000 + 77) % MOD32, 1)]


def test_correction_that_has_not_settled_breaks_the_contract():
    cycles = stream(3000)
    acquire(cycles, 60, 1)
    plan(cycles, 600, 100)
    landing = 6
    at = cycle_of_pair(cycles, derotate.boundary(100, landing, 576) >> 1) - derotate.SETTLE + 1
    correct(cycles[at], 0, 9, landing)
    with pytest.raises(derotate.ContractError):
        derotate.control(cycles, [(0, 8), (0, 8)])


def test_abort_drops_corrections_and_slips_but_keeps_the_increment():
    cycles = stream(4200)
    acquire(cycles, 60, 3_000_000)
    plan(cycles, 600, 401)
    correct(cycles[640], 0, 1000, 6)
    cycles[650].slip_valid = True
    cycles[650].slip_win = 7
    cycles[700].seq_abort = True
    correct(cycles[701], 0, 2000, 8)
    cycles[702].slip_valid = True
    cycles[702].slip_win = 8
    result = derotate.control(cycles, [(0, 8), (0, 8)])
    print(f"accepted {result.accepted}, slips {result.slips}, applied {result.applied}")
    assert result.accepted == [(640, 0, 6)]
    assert result.slips == [(650, 7, False)]
    assert result.applied == []
    assert all(pair.inc == (3_000_000, 3_000_000) and pair.ver == (0, 0)
               for pair in result.pairs if pair.pidx >= result.segments[-1].origin)


def test_plan_after_an_abort_runs_a_fresh_grid():
    cycles = stream(4200)
    acquire(cycles, 60, 3_000_000)
    plan(cycles, 600, 401)
    correct(cycles[640], 0, 1000, 6)
    cycles[700].seq_abort = True
    acquire(cycles, 900, -5_000)
    plan(cycles, 1500, 1801)
    correct(cycles[1520], 1, 7, 6)
    result = derotate.control(cycles, [(0, 8), (0, 8)])
    print(f"accepted {result.accepted}, applied {result.applied}")
    assert result.applied == [(derotate.boundary(1801, 6, 576), (-5_000 - 7) % MOD32, 1)]
