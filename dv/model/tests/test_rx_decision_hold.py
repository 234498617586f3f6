"""Transaction-level receiver: a later packet's decision holds the previous packet's windows."""

import dataclasses

import numpy as np
import pytest

from ck_model import air, channel, framer, rx

NUM_DATA = 12
PPM = 300.0

# The second packet's LS1 window is this many pairs behind the write side at its decision, inside the limit.
# It then waits behind the first packet's last windows until its lead passes the limit, so both levels must
# cut it in the same cycle.
SECOND_LEAD = 600


@pytest.fixture(scope="module")
def capture():
    tables = air.make_tables()
    config = rx.RxConfig(cp_long=0, num_data=NUM_DATA)
    config.ant_mask = 1
    sent = air.transmit(tables, NUM_DATA, cp=64, seed="model/decision-hold", lead=300, tail=300)
    samples = channel.receive(sent, num_ant=1, profile="awgn", snr_db=30.0, offset_hz=1.0e6, ppm=PPM,
                              seed="model/decision-hold").samples
    samples = samples[:, :samples.shape[1] // 2 * 2]

    # Leave room for the windows of the second packet, which starts near the end of the first
    samples = np.concatenate([samples, np.zeros((1, (NUM_DATA + 4) * 576), samples.dtype)], axis=1)
    alone = rx.receive(samples, tables, config)
    packet = alone.packets[0]
    assert packet.decision.ok and len(packet.windows) == NUM_DATA + 2, "the capture's packet is not received"
    assert packet.slips, "the capture's packet has no slip"
    return tables, config, samples, alone


def receive_with_second_decision(monkeypatch, tables, config, samples, decision_cycle):
    """Receive the capture's packet, then the same packet again as a second one decided in decision_cycle."""
    real = rx.acquire
    calls = []

    def acquire(masked, tables, config, metrics, search=0, origins=None):
        calls.append(search)
        if len(calls) > 2:
            return [], None, None, None
        events, packet, first, cycle = real(masked, tables, config, metrics, 0, origins=origins)
        if len(calls) == 2:
            written = decision_cycle - rx.INPUT_LATENCY - rx.DEROTATE_LATENCY
            decision = dataclasses.replace(packet.decision, start=2 * (written - SECOND_LEAD))
            packet = rx.PacketResult(trigger=packet.trigger, fall=packet.fall, angle=packet.angle,
                                     incr=packet.incr, decision=decision)
            cycle = decision_cycle
        return events, packet, first, cycle

    monkeypatch.setattr(rx, "acquire", acquire)
    return rx.receive(samples, tables, config)


def cycle_level_issues(result, first_decision, second_decision, config):
    """Issue cycles of both packets from the cycle-level framer stage fed the same events."""
    starts = [packet.decision.start % framer.SIDX_MOD for packet in result.packets]
    slips = [(cycle, 0, late, target) for cycle, late, target in result.packets[0].slips]
    slips += [(cycle, 1, late, target) for cycle, late, target in result.packets[1].slips]
    last = max([w.issue for p in result.packets for w in p.windows] + [c for c, *_ in slips]) + 4
    inputs = [framer.Inputs() for _ in range(last)]
    for pair in range(last - rx.rot_cycle(0)):
        item = inputs[rx.rot_cycle(pair)]
        item.rot_valid, item.rot_pidx = 1, pair % framer.PIDX_MOD
    for cycle, start in zip((first_decision, second_decision), starts):
        inputs[cycle].dec_valid, inputs[cycle].dec_ok, inputs[cycle].dec_start = 1, 1, start
    for cycle, pkt, late, target in slips:
        item = inputs[cycle]
        assert not item.slip_valid, f"two slips in cycle {cycle}"
        item.slip_valid, item.slip_pkt, item.slip_late = 1, pkt, int(late)
        item.slip_win = (target - framer.SLIP_DISTANCE) % framer.WIN_MOD
    slots = [framer.Context(cp_long=config.cp_long, num_data=config.num_data)] * 2
    stage = framer.Framer(lambda pidx: (0, 0))
    out = framer.Result()
    for cycle, item in enumerate(inputs):
        cur_pkt = int(cycle >= second_decision)
        stage.step(cycle, item, cur_pkt, slots, False, out)()
    return out.issue_cycles, [(cycle, symbols) for cycle, _, symbols in out.cuts]


@pytest.mark.parametrize("where", ["before_issue", "after_slip"])
def test_second_decision_holds_previous_windows(monkeypatch, capture, where):
    tables, config, samples, alone = capture
    packet = alone.packets[0]
    issues = [w.issue for w in packet.windows]
    first_decision = issues[0] - framer.ISSUE_AFTER_DECISION
    if where == "before_issue":
        second = issues[-3] - 1
    else:
        second = packet.slips[0][0] + 1
    print(f"decision of the second packet in cycle {second}, first packet issued at {issues}")

    result = receive_with_second_decision(monkeypatch, tables, config, samples, second)
    assert len(result.packets) == 2 and len(result.packets[0].windows) == NUM_DATA + 2
    got = [w.issue for p in result.packets for w in p.windows]
    want, cuts = cycle_level_issues(result, first_decision, second, config)
    assert got == want, f"transaction-level issues {got}, cycle-level {want}"
    assert [(cycle, symbols) for cycle, _, symbols in result.cuts] == cuts and len(cuts) == 1, (
        f"transaction-level cuts {result.cuts}, cycle-level {cuts}")

    # The hold must have moved the window that was due in the cycle after the decision
    held = [w.issue for w in result.packets[0].windows]
    if second + 1 in issues:
        assert second + 1 not in held and held[issues.index(second + 1)] == second + 2
    else:
        assert held == issues
    assert (result.packets[0].end, result.packets[0].rearm) == (packet.end, packet.rearm)
