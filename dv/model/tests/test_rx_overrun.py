"""Transaction-level receiver: a packet cut by the alignment buffer's overrun rule."""

import dataclasses

import numpy as np
import pytest

from ck_model import air, channel, framer, out_buffer, rx

NUM_DATA = 16
PPM = 300.0

# Decide so late that the LS1 window waits one pair below the limit, so the first costly slip cuts the packet
DECISION_LEAD = 1019


@pytest.fixture(scope="module")
def capture():
    tables = air.make_tables()
    config = rx.RxConfig(cp_long=0, num_data=NUM_DATA)
    config.ant_mask = 1
    sent = air.transmit(tables, NUM_DATA, cp=64, seed="model/overrun", lead=300, tail=2400)
    samples = channel.receive(sent, num_ant=1, profile="awgn", snr_db=30.0, offset_hz=1.0e6, ppm=PPM,
                              seed="model/overrun").samples
    samples = samples[:, :samples.shape[1] // 2 * 2]
    alone = rx.receive(samples, tables, config)
    packet = alone.packets[0]
    assert packet.decision.ok and len(packet.windows) == NUM_DATA + 2, "the capture's packet is not received"
    assert [late for _, late, _ in packet.slips][:2] == [False, False], "the capture needs two early slips"
    return tables, config, samples, alone


def receive_decided_late(monkeypatch, tables, config, samples, lead):
    """Receive the capture's packet with its decision moved to the cycle that gives the LS1 window a lead."""
    real = rx.acquire

    def acquire(masked, tables, config, metrics, search=0, origins=None):
        events, packet, first, cycle = real(masked, tables, config, metrics, search, origins=origins)
        if packet is not None:
            cycle = (packet.decision.start >> 1) + lead + rx.INPUT_LATENCY + rx.DEROTATE_LATENCY
        return events, packet, first, cycle

    monkeypatch.setattr(rx, "acquire", acquire)
    return rx.receive(samples, tables, config)


def cycle_level(result, decision_cycle, config, pairs):
    """Issues, acknowledgements and cuts of the cycle-level framer stage fed the same events."""
    packet = result.packets[0]
    requests = [(cycle, late, target) for cycle, late, target in packet.slips]
    if packet.cut is not None:
        requests += [(track.cycle, track.slip_late, k + 2 + framer.SLIP_DISTANCE)
                     for k, track in enumerate(packet.tracks)
                     if track.slip_late is not None and track.cycle >= packet.cut[0]]
    last = (packet.cut[0] if packet.cut else packet.windows[-1].issue) + 300
    inputs = [framer.Inputs() for _ in range(last)]
    for pair in range(min(last - rx.rot_cycle(0), pairs)):
        item = inputs[rx.rot_cycle(pair)]
        item.rot_valid, item.rot_pidx = 1, pair % framer.PIDX_MOD
    item = inputs[decision_cycle]
    item.dec_valid, item.dec_ok, item.dec_start = 1, 1, packet.decision.start % framer.SIDX_MOD
    for cycle, late, target in requests:
        if cycle < last:
            item = inputs[cycle]
            item.slip_valid, item.slip_late = 1, int(late)
            item.slip_win = (target - framer.SLIP_DISTANCE) % framer.WIN_MOD
    slots = [framer.Context(cp_long=config.cp_long, num_data=config.num_data)] * 2
    stage = framer.Framer(lambda pidx: (0, 0))
    out = framer.Result()
    for cycle, item in enumerate(inputs):
        stage.step(cycle, item, 0, slots, False, out)()
        if stage.slip_ack is not None:
            out.slip_ack.append((cycle + 1,) + stage.slip_ack)
    return out


@pytest.mark.parametrize("lead", [DECISION_LEAD - 2, DECISION_LEAD])
def test_late_decision_cuts_at_the_first_costly_slip(monkeypatch, capture, lead):
    tables, config, samples, alone = capture
    decision_cycle = (alone.packets[0].decision.start >> 1) + lead + rx.INPUT_LATENCY + rx.DEROTATE_LATENCY
    result = receive_decided_late(monkeypatch, tables, config, samples, lead)
    packet = result.packets[0]
    stage = cycle_level(result, decision_cycle, config, samples.shape[1] // 2)
    start = packet.decision.start
    print(f"LS1 start {start}, lead {lead}: issues {[w.issue for w in packet.windows]}, slips {packet.slips}, "
          f"cut {packet.cut}, cycle-level cuts {stage.cuts}")

    # Expect every window before the cut at the limit, and both levels to agree
    assert [w.issue for w in packet.windows] == stage.issue_cycles
    assert [(cycle, symbols) for cycle, _, symbols in result.cuts] == [(c, s) for c, _, s in stage.cuts]
    assert [(cycle + 1, int(late), target) for cycle, late, target in packet.slips] == [
        (cycle, late, target) for cycle, _, late, target in stage.slip_ack]

    # Work out the window that the first slip costing a pair moves
    costly = [target for n, (_, late, target) in enumerate(packet.slips)
              if ((start - n) >> 1) - ((start - n - 1) >> 1)]
    if lead == DECISION_LEAD:
        assert packet.cut is not None and costly
        target = costly[0]
        assert len(packet.windows) == target and packet.cut == (packet.windows[-1].issue + 288, target - 2)
        assert result.cuts == [(packet.cut[0] + 1, 0, target - 2)]
    else:
        assert packet.cut is None and len(packet.windows) == NUM_DATA + 2


def test_cut_packet_delivers_its_issued_symbols_marked(monkeypatch, capture):
    tables, config, samples, alone = capture
    result = receive_decided_late(monkeypatch, tables, config, samples, DECISION_LEAD)
    packet = result.packets[0]
    symbols = packet.cut[1]
    beats = [beat for _, beat in result.stream]
    print(f"cut {packet.cut}: {len(beats)} beats delivered, early ends at "
          f"{[n for n, beat in enumerate(beats) if beat['early_end']]}")
    assert len(beats) == 192 * symbols and symbols > 0
    assert [n for n, beat in enumerate(beats) if beat["early_end"]] == [len(beats) - 1]
    assert not any(beat["pkt_last"] for beat in beats) and beats[0]["pkt_first"]
    assert result.drops == [] and result.early_end_lost == []

    # The values are those of the packet received without the cut
    whole = [beat for _, beat in alone.stream][:len(beats)]
    assert [beat["lanes"] for beat in beats] == [beat["lanes"] for beat in whole]

    # The sequencer still re-arms at the end counted with the acknowledged slips
    total = sum(1 if late else -1 for _, late, _ in packet.slips)
    assert packet.end == packet.decision.start + config.timing.backoff + 512 + (NUM_DATA + 1) * 576 + total


def synthetic_packet(first, symbols, cut_symbols=None, cut_cycle=0):
    """A packet record with symbols of 192 beats, one symbol every 288 cycles from cycle first."""
    beats = []
    for s in range(symbols):
        for i in range(192):
            beats.append({"lanes": [(s, i, 0), (i, s, 1)], "last": i == 191, "pkt_first": s == 0 and i == 0,
                          "pkt_last": s == symbols - 1 and i == 191, "early_end": False,
                          "cycle": first + 288 * s + i})
    packet = rx.PacketResult(trigger=0, fall=0, angle=0, incr=0, decision=None, beats=beats)
    if cut_symbols is not None:
        packet.cut = (cut_cycle, cut_symbols)
        packet.beats = beats[:192 * cut_symbols]
    return packet


def deliver(packets, ready=None):
    result = rx.RxResult(packets=packets, beats=[beat for packet in packets for beat in packet.beats])
    return rx._deliver(result, ready=ready)


def test_cut_without_data_symbols_reports_the_lost_mark():
    result = deliver([synthetic_packet(1000, 2, cut_symbols=0, cut_cycle=700), synthetic_packet(3000, 2)])
    beats = [beat for _, beat in result.stream]
    assert result.cuts == [(701, 0, 0)] and result.early_end_lost == [701]
    assert len(beats) == 384 and beats[0]["pkt_first"] and beats[-1]["pkt_last"]
    assert not any(beat["early_end"] for beat in beats)


def test_symbol_buffer_drop_before_the_cut_leaves_the_drop_alone():
    stall = {cycle: False for cycle in range(900, 2200)}
    first = synthetic_packet(1000, 4, cut_symbols=3, cut_cycle=800)
    cut = deliver([first, synthetic_packet(4000, 2)], stall)
    plain = deliver([dataclasses.replace(first, cut=None), synthetic_packet(4000, 2)], stall)
    print(f"drops {cut.drops}, marks {[n for n, (_, b) in enumerate(cut.stream) if b['early_end']]}")
    assert len(cut.drops) == 1 and cut.drops == plain.drops
    assert [(c, b["early_end"]) for c, b in cut.stream] == [(c, b["early_end"]) for c, b in plain.stream]
    assert cut.early_end_lost == plain.early_end_lost
    assert cut.stream[-1][1]["pkt_last"] and cut.cuts == [(801, 0, 3)]
