"""Framer and packet sequencer stage."""

import random

import pytest

from ck_model import framer

ROT_DELAY = 12
DEC_LAG = 1400


def version_of_pair(pidx):
    return tuple((2 * pidx + e) // 3 % 16 for e in (0, 1))


class Stimulus:
    """Input stream with packet events, one Inputs per cycle."""

    def __init__(self, length, num_data, cp_long=0, backoff=0, valid=None):
        self.inputs = [framer.Inputs(cp_long=cp_long, num_data=num_data, backoff=backoff) for _ in range(length)]
        self.pair_cycle = {}
        self.write_cycle = {}
        pidx = 0
        for cycle in range(length):
            if valid is not None and not valid[cycle]:
                continue
            self.set(cycle, smp_valid=1, smp_pidx=pidx % framer.PIDX_MOD)
            self.pair_cycle[pidx] = cycle
            if cycle + ROT_DELAY < length:
                self.set(cycle + ROT_DELAY, rot_valid=1, rot_pidx=pidx % framer.PIDX_MOD)
                self.write_cycle[pidx] = cycle + ROT_DELAY
            pidx += 1

    def set(self, cycle, **fields):
        for name, value in fields.items():
            setattr(self.inputs[cycle], name, value)

    def packet(self, start, ok=True):
        """Trigger, plateau fall and decision of a packet whose LS1 window starts at sample start."""
        self.set(self.pair_cycle[(start - 768) // 2], agc_freeze=1)
        self.set(self.pair_cycle[(start - 64) // 2], fall_valid=1)
        decision = self.pair_cycle[(start + DEC_LAG) // 2] + ROT_DELAY
        self.set(decision, dec_valid=1, dec_ok=int(ok), dec_start=start % framer.SIDX_MOD)
        return decision

    def slip(self, cycle, late, target, pkt=0):
        self.set(cycle, slip_valid=1, slip_pkt=pkt, slip_late=int(late),
                 slip_win=(target - framer.SLIP_DISTANCE) % framer.WIN_MOD)

    def run(self):
        return framer.Model(version_of_pair).run(self.inputs)


def expected_issues(stimulus, decision, start, num_data, period, slips=(), held=()):
    """Issue cycles by the transaction-level rule."""
    issues = []
    last = None
    for k in range(num_data + 2):
        window = framer.window_start(start, k, period, framer.slip_offset(slips, k))
        write = stimulus.write_cycle[framer.window_last_pair(window)]
        last = framer.earliest_issue(decision, write, last, period, held)
        issues.append(last)
    return issues


@pytest.mark.parametrize("start,cp_long,num_data", [(1800, 0, 4), (2001, 1, 3), (1800, 0, 0)])
def test_windows_and_tags_of_one_packet(start, cp_long, num_data):
    stimulus = Stimulus(7000, num_data, cp_long)
    decision = stimulus.packet(start)
    result = stimulus.run()
    period = framer.period(cp_long)
    issues = expected_issues(stimulus, decision, start, num_data, period)
    print(f"decision in cycle {decision}, issues {result.issue_cycles}")
    assert result.issue_cycles == issues
    assert len(result.windows) == num_data + 2
    for k, window in enumerate(result.windows):
        assert window.start == start + k * period
        assert window.first == issues[k] + framer.ISSUE_TO_FIRST
        assert window.kind == min(k, 2) and window.index == max(0, k - 2)
        assert window.last == int(k == num_data + 1) and window.slip == 0
        assert window.nco_ver == version_of_pair(window.start >> 1)[window.start & 1]
    assert result.pkt_done == [(issues[-1] + framer.ISSUE_TO_DONE, 0)]


def test_spacing_holds_the_cadence_after_a_backlog():
    stimulus = Stimulus(7000, 6)
    stimulus.packet(1800)
    issues = stimulus.run().issue_cycles
    steps = [later - earlier for earlier, later in zip(issues, issues[1:])]
    print(f"issue steps {steps}")
    assert min(steps) >= 288


def test_input_gaps_keep_the_issue_rule():
    rng = random.Random(7)
    valid = [int(rng.random() < 0.7) for _ in range(12000)]
    stimulus = Stimulus(12000, 5, cp_long=1, valid=valid)
    decision = stimulus.packet(2001)
    result = stimulus.run()
    issues = expected_issues(stimulus, decision, 2001, 5, 640)
    print(f"issues {result.issue_cycles}, rule {issues}")
    assert result.issue_cycles == issues
    assert [w.start for w in result.windows] == [2001 + k * 640 for k in range(7)]


def test_slips_move_their_window_and_the_later_ones():
    stimulus = Stimulus(8000, 12)
    stimulus.packet(1800)
    issues = stimulus.run().issue_cycles
    stimulus.slip(issues[3] + 100, True, 8)
    stimulus.slip(issues[8], False, 9)
    stimulus.slip(issues[10] + 10, True, 14)
    result = stimulus.run()
    offsets = [w.start - 1800 - k * 576 for k, w in enumerate(result.windows)]
    flags = [w.slip for w in result.windows]
    print(f"offsets {offsets}, acknowledged {result.slip_ack}")
    assert offsets == [0] * 8 + [1] + [0] * 5
    assert flags == [0] * 8 + [1, 1] + [0] * 4
    assert result.slip_ack == [(issues[3] + 101, 0, 1, 8), (issues[8] + 1, 0, 0, 9)]


def test_slip_two_cycles_before_its_window_keeps_the_issue():
    stimulus = Stimulus(8000, 8)
    stimulus.packet(1800)
    issues = stimulus.run().issue_cycles
    stimulus.slip(issues[7] - 2, False, 7)
    result = stimulus.run()
    print(f"issues {issues}, with the slip {result.issue_cycles}")
    assert result.issue_cycles == issues
    assert result.windows[7].start == 1800 + 7 * 576 - 1 and result.windows[7].slip == 1


def test_slip_in_the_cycle_before_an_issue_holds_it():
    stimulus = Stimulus(8000, 8)
    decision = stimulus.packet(1800)
    issues = stimulus.run().issue_cycles
    stimulus.slip(issues[5] - 1, False, 8)
    result = stimulus.run()
    rule = expected_issues(stimulus, decision, 1800, 8, 576, slips=[(8, False)], held={issues[5] - 1})
    print(f"issues {result.issue_cycles}, rule {rule}")
    assert result.issue_cycles[5] == issues[5] + 1
    assert result.issue_cycles == rule


def test_slips_outside_the_packet_are_discarded():
    stimulus = Stimulus(8000, 4)
    decision = stimulus.packet(1800)
    stimulus.slip(decision - 5, True, 6)
    stimulus.slip(decision + 20, True, 6)
    stimulus.slip(decision + 30, False, 5, pkt=1)
    result = stimulus.run()
    print(f"acknowledged {result.slip_ack}")
    assert result.slip_ack == []
    assert [w.start for w in result.windows] == [1800 + k * 576 for k in range(6)]


def test_slip_for_an_issued_window_breaks_the_contract():
    stimulus = Stimulus(8000, 8)
    stimulus.packet(1800)
    issues = stimulus.run().issue_cycles
    stimulus.slip(issues[7] + 1, True, 7)
    with pytest.raises(framer.ContractError):
        stimulus.run()


@pytest.mark.parametrize("slips", [0, 1, -1])
def test_rearm_two_cycles_after_the_last_sample(slips):
    cp_long, num_data, backoff, start = 1, 8, 5, 2600
    stimulus = Stimulus(9000, num_data, cp_long, backoff=backoff)
    decision = stimulus.packet(start)
    issues = stimulus.run().issue_cycles
    if slips:
        stimulus.slip(issues[2] + 20, slips > 0, 6)
    result = stimulus.run()
    end = start + backoff + 512 + (num_data + 1) * 640 + slips
    want = stimulus.pair_cycle[(end - 1) // 2] + 2

    def passed(bound):
        return stimulus.pair_cycle[(bound - 1) // 2] + 1

    rule = framer.packet_end(start, backoff, num_data, 640, slips, decision, passed)
    print(f"packet end {end}, rearm {result.strobes['rearm']}, rule {rule}")
    assert rule == (end, want)
    assert result.strobes["rearm"] == [want]
    assert want in result.strobes["agc_release"]


def test_short_packet_rearms_after_the_decision():
    stimulus = Stimulus(5000, 0)
    decision = stimulus.packet(1800)
    result = stimulus.run()
    print(f"decision in cycle {decision}, rearm {result.strobes['rearm']}")
    assert result.strobes["rearm"] == [decision + 3]


def test_sync_failure_keeps_the_packet_bit():
    stimulus = Stimulus(9000, 2)
    stimulus.packet(1800, ok=False)
    second = stimulus.packet(4400)
    result = stimulus.run()
    print(f"sync failures {result.strobes['stat_sync_fail']}, windows {[w.tag() for w in result.windows]}")
    assert len(result.strobes["stat_sync_fail"]) == 1
    assert [w.pkt for w in result.windows] == [0] * 4
    assert result.issue_cycles[0] >= second + framer.ISSUE_AFTER_DECISION


def test_enable_clear_strobes():
    stimulus = Stimulus(6000, 4)
    stimulus.packet(1800)
    issues = stimulus.run().issue_cycles
    stimulus.set(issues[2] + 40, enable=0)
    stimulus.set(issues[2] + 41, enable=0)
    result = stimulus.run()
    clear = issues[2] + 40
    print(f"abort {result.strobes['seq_abort']}, release {result.strobes['agc_release']}")
    assert result.strobes["seq_abort"] == [clear + 1]
    assert result.strobes["agc_release"] == [clear + 1]
    assert len(result.windows) == 3
    assert result.pkt_done == []


def test_back_to_back_packets_use_their_own_contexts():
    stimulus = Stimulus(8000, 2)
    first_end = 1800 + 512 + 3 * 576
    stimulus.packet(1800)
    second = first_end + 1024
    freeze = stimulus.pair_cycle[(second - 768) // 2]
    for cycle in range(stimulus.pair_cycle[(1800 - 768) // 2] + 1, len(stimulus.inputs)):
        stimulus.set(cycle, cp_long=1, num_data=1)
    stimulus.packet(second)
    result = stimulus.run()
    tags = [(w.pkt, w.kind, w.last) for w in result.windows]
    print(f"rearm {result.strobes['rearm']}, second trigger {freeze}, tags {tags}")
    assert tags == [(0, 0, 0), (0, 1, 0), (0, 2, 0), (0, 2, 1), (1, 0, 0), (1, 1, 0), (1, 2, 1)]
    assert [w.start for w in result.windows[4:]] == [second + k * 640 for k in range(3)]
    assert result.strobes["rearm"][0] < freeze


@pytest.mark.parametrize("lead,late,shift", [(1, True, 0), (2, True, 1), (2, False, 0), (3, False, 0)])
def test_slip_answered_as_the_final_bound_passes(lead, late, shift):
    num_data, start = 4, 1800
    stimulus = Stimulus(7000, num_data)
    stimulus.packet(start)
    plan = stimulus.run()
    final = plan.strobes["rearm"][0] - 1
    assert plan.issue_cycles[-1] > final
    stimulus.slip(final - lead, late, num_data + 1)
    result = stimulus.run()
    print(f"final bound passed in cycle {final}, slip in cycle {final - lead}, rearm {result.strobes['rearm']}")
    assert result.slip_ack == [(final - lead + 1, 0, int(late), num_data + 1)]
    assert result.strobes["rearm"] == [final + 1 + shift]
    assert result.windows[-1].start == start + (num_data + 1) * 576 + (1 if late else -1)


def decide_at_lead(stimulus, start, lead, ok=True):
    """Decision of a packet whose LS1 window's first pair is lead pairs behind the write side."""
    decision = stimulus.write_cycle[start // 2 + lead - 1] + 1
    stimulus.set(decision, dec_valid=1, dec_ok=int(ok), dec_start=start % framer.SIDX_MOD)
    return decision


def limit_packet(start, lead, num_data=8, length=9000):
    """A packet decided so late that every window waits at the given lead before its issue."""
    stimulus = Stimulus(length, num_data)
    stimulus.set(stimulus.pair_cycle[(start - 768) // 2], agc_freeze=1)
    stimulus.set(stimulus.pair_cycle[(start - 64) // 2], fall_valid=1)
    decision = decide_at_lead(stimulus, start, lead)
    return stimulus, decision


@pytest.mark.parametrize("lead,cut", [(1019, False), (1020, True)])
def test_overrun_exactly_at_the_limit(lead, cut):
    stimulus, decision = limit_packet(1800, lead)
    result = stimulus.run()
    print(f"decision lead {lead}: issues {result.issue_cycles}, cuts {result.cuts}")
    if cut:
        assert result.windows == [] and result.cuts == [(decision + 3, 0, 0)]
        assert result.pkt_done == []
    else:
        assert len(result.windows) == 10 and result.cuts == []
        assert result.issue_cycles[0] == decision + 2
        steps = {later - earlier for earlier, later in zip(result.issue_cycles, result.issue_cycles[1:])}
        assert steps == {288}
        assert result.pkt_done == [(result.issue_cycles[-1] + framer.ISSUE_TO_DONE, 0)]


def test_decision_past_the_limit_breaks_the_contract():
    stimulus, _ = limit_packet(1800, 1021)
    with pytest.raises(framer.ContractError):
        stimulus.run()


@pytest.mark.parametrize("start,cut", [(1800, True), (1801, False)])
def test_early_slip_at_the_limit_cuts_an_even_window(start, cut):
    stimulus, _ = limit_packet(start, 1019)
    issues = stimulus.run().issue_cycles
    stimulus.slip(issues[2] + 100, False, 8)
    result = stimulus.run()
    print(f"start {start}: issues {result.issue_cycles}, cuts {result.cuts}, acks {result.slip_ack}")
    assert result.slip_ack == [(issues[2] + 101, 0, 0, 8)]
    if cut:
        assert len(result.windows) == 8 and result.cuts == [(issues[8] + 1, 0, 6)]
        assert result.pkt_done == []
    else:
        assert len(result.windows) == 10 and result.cuts == []
        assert result.windows[8].start == start + 8 * 576 - 1


def test_slip_holding_an_issue_at_the_limit_cuts():
    stimulus, _ = limit_packet(1801, 1019)
    issues = stimulus.run().issue_cycles
    stimulus.slip(issues[5] - 1, True, 9)
    result = stimulus.run()
    print(f"issues {result.issue_cycles}, cuts {result.cuts}, acks {result.slip_ack}")
    assert result.slip_ack == [(issues[5], 0, 1, 9)]
    assert result.issue_cycles == issues[:5]
    assert result.cuts == [(issues[5] + 2, 0, 3)]


def test_slip_in_the_cut_cycle_is_discarded():
    stimulus, _ = limit_packet(1800, 1019)
    issues = stimulus.run().issue_cycles
    stimulus.slip(issues[2] + 100, False, 8)
    stimulus.slip(issues[8], True, 9)
    result = stimulus.run()
    print(f"cuts {result.cuts}, acks {result.slip_ack}")
    assert result.cuts == [(issues[8] + 1, 0, 6)]
    assert result.slip_ack == [(issues[2] + 101, 0, 0, 8)]


def test_abort_in_the_cut_cycle_wins():
    stimulus, _ = limit_packet(1800, 1019)
    issues = stimulus.run().issue_cycles
    stimulus.slip(issues[2] + 100, False, 8)
    stimulus.set(issues[8] - 1, enable=0)
    result = stimulus.run()
    print(f"abort {result.strobes['seq_abort']}, cuts {result.cuts}, windows {len(result.windows)}")
    assert result.strobes["seq_abort"] == [issues[8]]
    assert result.cuts == [] and len(result.windows) == 8


def test_disable_in_the_cut_cycle_still_cuts():
    stimulus, _ = limit_packet(1800, 1019)
    issues = stimulus.run().issue_cycles
    stimulus.slip(issues[2] + 100, False, 8)
    stimulus.set(issues[8], enable=0)
    result = stimulus.run()
    print(f"abort {result.strobes['seq_abort']}, cuts {result.cuts}")
    assert result.strobes["seq_abort"] == [issues[8] + 1]
    assert result.cuts == [(issues[8] + 1, 0, 6)]


@pytest.mark.parametrize("other_slip", [True, False])
def test_cut_packet_hands_the_head_to_the_next_packet(other_slip):
    num_data = 4
    stimulus, _ = limit_packet(1800, 1019, num_data=num_data, length=12000)
    plan = stimulus.run()
    issues = plan.issue_cycles
    rearm = plan.strobes["rearm"][0]

    # Decide the next packet while the first still waits for its last window, slipped early to cut it
    stimulus.slip(issues[0] + 100, False, num_data + 1)
    second = 2 * (rearm - 2) + 768 + 64
    stimulus.set(stimulus.pair_cycle[(second - 768) // 2], agc_freeze=1)
    stimulus.set(stimulus.pair_cycle[(second - 64) // 2], fall_valid=1)
    for cycle in range(stimulus.pair_cycle[(1800 - 768) // 2] + 1, len(stimulus.inputs)):
        stimulus.set(cycle, cp_long=1, num_data=2)
    decision = decide_at_lead(stimulus, second, 300)
    cut_cycle = issues[num_data + 1]
    assert decision < cut_cycle, f"second decision in cycle {decision}, after the cut in cycle {cut_cycle}"
    stimulus.slip(cut_cycle, True, 7, pkt=0)
    if other_slip:
        stimulus.slip(cut_cycle, True, 3, pkt=1)
    result = stimulus.run()
    tags = [(w.pkt, w.kind, w.last) for w in result.windows]
    print(f"decision {decision}, cuts {result.cuts}, issues {result.issue_cycles}, tags {tags}, "
          f"acks {result.slip_ack}")
    assert result.cuts == [(cut_cycle + 1, 0, num_data - 1)]
    assert tags == [(0, 0, 0), (0, 1, 0), (0, 2, 0), (0, 2, 0), (0, 2, 0), (1, 0, 0), (1, 1, 0), (1, 2, 0), (1, 2, 1)]

    # The head moves to the next packet after the cut cycle, and the cut holds the issue in the cycle after it
    assert result.issue_cycles[5] == cut_cycle + 2
    other = [(cut_cycle + 1, 1, 1, 3)] if other_slip else []
    assert result.slip_ack == [(issues[0] + 101, 0, 0, num_data + 1)] + other
    assert result.pkt_done == [(result.issue_cycles[-1] + framer.ISSUE_TO_DONE, 1)]
