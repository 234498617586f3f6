"""Symbol buffer model."""

import numpy as np

from ck_model import equalize, out_buffer


def packet_beats(symbols, tag):
    beats = []
    for index in range(symbols):
        symbol = equalize.EqualizedSymbol(bins=np.arange(384), i=np.full(384, tag), q=np.full(384, index),
                                          weight=np.arange(384) % 256)
        beats.extend(equalize.beats(symbol, index == 0, index == symbols - 1))
    return beats


def schedule(beats, start, period=288, gaps=(60, 100, 140, 170, 185, 190, 195, 197, 198)):
    """Beat arrival cycles: 192 beats over a 201-cycle pass every period, with empty cycles."""
    positions = [c for c in range(201) if c not in gaps][:192]
    arrivals = {}
    for number, beat in enumerate(beats):
        symbol, j = divmod(number, 192)
        arrivals[start + symbol * period + positions[j]] = beat
    return arrivals, positions


def test_whole_packet_with_ready_high():
    beats = packet_beats(4, 1)
    arrivals, _ = schedule(beats, 10)
    transfers, drops, lost = out_buffer.run(arrivals, 2000)
    assert [t[1] for t in transfers] == beats
    assert not drops and not lost
    first_last = max(c for c, b in arrivals.items() if b is beats[191])
    assert transfers[0][0] == first_last + 3


def stall_case(stall, period=288):
    beats = packet_beats(6, 2)
    arrivals, positions = schedule(beats, 10, period)
    visible = 10 + period + positions[191] + 1
    ready = {cycle: False for cycle in range(visible, visible + stall)}
    return beats, out_buffer.run(arrivals, 4000, ready=ready), positions


def test_stall_bound():
    for period, bound in ((288, 376), (320, 440)):
        beats, (transfers, drops, lost), positions = stall_case(bound, period)
        assert positions[191] - positions[2] == 198
        assert not drops and [t[1] for t in transfers] == beats
        _, (transfers, drops, lost), _ = stall_case(bound + 1, period)
        assert len(drops) == 1
        marked = [t for t in transfers if t[2]]
        assert len(marked) == 1 and marked[0][1]["last"]
        assert len(transfers) % 192 == 0


def test_drop_then_clean_packet():
    first = packet_beats(6, 3)
    second = packet_beats(2, 4)
    arrivals, _ = schedule(first + second, 10)
    ready = {cycle: False for cycle in range(400, 1400)}
    transfers, drops, lost = out_buffer.run(arrivals, 6000, ready=ready)
    assert len(drops) == 1
    delivered = [t[1] for t in transfers]
    assert delivered[-2 * 192:] == second
    assert any(t[2] for t in transfers)


def test_disable_mid_packet():
    beats = packet_beats(4, 5)
    arrivals, positions = schedule(beats, 10)

    # Cut while the newest committed beat still waits
    cut = 10 + 2 * 288 + 50
    enable = {cycle: False for cycle in range(cut, cut + 5)}
    transfers, drops, lost = out_buffer.run(arrivals, 3000, enable=enable)
    assert len(transfers) == 2 * 192 and not drops and not lost
    assert [t[2] for t in transfers].index(True) == 2 * 192 - 1

    # Cut after it has been presented
    cut = 10 + 2 * 288 + 150
    enable = {cycle: False for cycle in range(cut, cut + 5)}
    transfers, drops, lost = out_buffer.run(arrivals, 3000, enable=enable)
    assert len(transfers) == 2 * 192 and not any(t[2] for t in transfers)
    assert lost == [cut + 1]


def longest_from(start, period, beats, arrivals, cycles, limit):
    """Longest stall from one start cycle that drops nothing, searched by halving."""
    low, high = 0, limit
    while low < high:
        middle = (low + high + 1) // 2
        ready = {cycle: False for cycle in range(start, start + middle)}
        _, drops, _ = out_buffer.run(arrivals, cycles, ready=ready)
        if drops:
            high = middle - 1
        else:
            low = middle
    return low


def test_stall_bound_from_any_start():
    for period, any_start, from_visible in ((288, 374, 376), (320, 438, 440)):
        beats = packet_beats(4, 6)
        arrivals, positions = schedule(beats, 10, period)
        visible = 10 + period + positions[191] + 1
        cycles = 10 + 4 * period + 1200

        # Check the stated figure at every start over one symbol period
        worst = None
        for start in range(visible - period, visible):
            ready = {cycle: False for cycle in range(start, start + any_start)}
            _, drops, _ = out_buffer.run(arrivals, cycles, ready=ready)
            assert not drops, f"period {period}: a {any_start}-cycle stall from cycle {start} drops"
            if worst is None:
                longer = {cycle: False for cycle in range(start, start + any_start + 1)}
                if out_buffer.run(arrivals, cycles, ready=longer)[1]:
                    worst = start
        print(f"period {period}: {any_start} cycles from any start lose nothing, "
              f"one more drops from cycle {worst} ({worst - visible} from the visible cycle)")
        assert worst is not None
        assert longest_from(visible, period, beats, arrivals, cycles, 600) == from_visible


def test_reset_empties_the_buffer():
    beats = packet_beats(2, 6)
    arrivals, positions = schedule(beats, 10)
    buffer = out_buffer.OutBuffer()
    shown = []
    for cycle in range(10 + 288 + positions[191] + 6):
        out = buffer.step(arrivals.get(cycle), tready=False)
        shown.append(out.tvalid)
    assert shown[-1] and buffer.held + len(buffer.queue) == 2 * 192

    # The port shows the state of the reset cycle, then nothing
    during = buffer.step(reset=True)
    assert during.tvalid and not during.transfer
    after = buffer.step(tready=True)
    assert not after.tvalid and buffer.held == 0 and buffer.visible == 0 and not buffer.open
