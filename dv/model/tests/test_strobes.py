"""Gain strobes and the sequencer's reaction to the detector."""

import itertools

import numpy as np
import pytest

from ck_model import air, channel, framer, rx, strobes
from ck_model.seeds import named_rng
from ck_model.strobes import ACQ, FINE, IDLE, RUN, SEARCH

LENGTH = 600
NOISE_RMS = 512 / np.sqrt(2) / np.sqrt(10)


class Events:
    """Sequencer inputs with pairs in every cycle and detector events placed by cycle."""

    def __init__(self, length=LENGTH):
        self.inputs = [framer.Inputs(smp_valid=1, smp_pidx=cycle % framer.PIDX_MOD, num_data=1)
                       for cycle in range(length)]

    def set(self, cycle, **fields):
        for name, value in fields.items():
            setattr(self.inputs[cycle], name, value)
        return self

    def run(self):
        model = framer.Model(lambda pidx: (0, 0))
        result = model.run(self.inputs)
        return model, result


def state_at(result, cycle):
    return [state for start, state in result.states if start <= cycle][-1]


def gain(result):
    return result.strobes["agc_freeze"], result.strobes["agc_release"]


def test_port_strobes_never_meet_and_toggle_the_level():
    for state, frozen, trigger, false_trigger in itertools.product(range(5), (False, True), (False, True),
                                                                  (False, True)):
        freeze, release, after = strobes.port_strobes(state, frozen, trigger, false_trigger)
        print(f"state {state} G {frozen} F {trigger} R {false_trigger}: freeze {freeze} release {release}")
        assert not (freeze and release)
        assert after == (frozen != (freeze or release))
        assert not freeze or not frozen
        assert not release or frozen or state == ACQ


def test_trigger_freezes_and_false_trigger_releases_in_their_cycles():
    model, result = Events().set(100, agc_freeze=1).set(300, false_trig=1).run()
    print(f"strobes {gain(result)}, states {result.states}")
    assert gain(result) == ([100], [300])
    assert state_at(result, 101) == ACQ and state_at(result, 301) == SEARCH
    assert result.strobes["stat_detect"] == [101] and result.strobes["stat_false_trig"] == [301]


def test_trigger_with_own_false_trigger_releases_one_cycle_later():
    model, result = Events().set(100, agc_freeze=1, false_trig=1, trig_sidx=0).run()
    print(f"strobes {gain(result)}, states {result.states}")
    assert gain(result) == ([100], [101])
    assert state_at(result, 101) == SEARCH and state_at(result, 102) == SEARCH
    assert result.strobes["stat_detect"] == [101] and result.strobes["stat_false_trig"] == [101]


def test_new_trigger_takes_over_the_owed_release():
    events = Events().set(100, agc_freeze=1, false_trig=1, trig_sidx=0).set(101, agc_freeze=1, trig_sidx=1)
    model, result = events.set(400, false_trig=1).run()
    print(f"strobes {gain(result)}, states {result.states}")
    assert gain(result) == ([100], [400])
    assert state_at(result, 102) == ACQ and state_at(result, 401) == SEARCH
    assert result.strobes["stat_detect"] == [101, 102] and result.strobes["stat_false_trig"] == [101, 401]


def test_second_abandoned_trigger_keeps_the_release_owed():
    events = Events().set(100, agc_freeze=1, false_trig=1).set(101, agc_freeze=1, false_trig=1)
    model, result = events.run()
    print(f"strobes {gain(result)}, states {result.states}")
    assert gain(result) == ([100], [102])
    assert state_at(result, 103) == SEARCH
    assert result.strobes["stat_detect"] == [101, 102] and result.strobes["stat_false_trig"] == [101, 102]


def test_false_then_trigger_in_acquisition_follows_the_new_trigger():
    events = Events().set(100, agc_freeze=1, trig_sidx=1)
    for cycle in range(101, LENGTH):
        events.set(cycle, num_data=7, backoff=5)
    events.set(150, false_trig=1, agc_freeze=1, trig_sidx=1)
    model, result = events.run()
    print(f"strobes {gain(result)}, states {result.states}, slots {model.sequencer.slots}")
    assert gain(result) == ([100], [])
    assert result.states == [(0, IDLE), (1, SEARCH), (101, ACQ)]
    assert result.strobes["stat_detect"] == [101, 151] and result.strobes["stat_false_trig"] == [151]

    # Copy the committed set into the same packet bit
    sequencer = model.sequencer
    assert sequencer.cur_pkt == 0 and sequencer.fill_pkt == 0
    assert (sequencer.slots[0].num_data, sequencer.slots[0].backoff) == (7, 5)
    assert sequencer.frozen


def test_false_then_trigger_then_false_trigger_releases_once():
    events = Events().set(100, agc_freeze=1, trig_sidx=1).set(101, false_trig=1, agc_freeze=1, trig_sidx=1)
    model, result = events.set(200, false_trig=1).run()
    print(f"strobes {gain(result)}, states {result.states}")
    assert gain(result) == ([100], [200])
    assert result.strobes["stat_false_trig"] == [102, 201]


@pytest.mark.parametrize("state_cycle,trig_sidx,message", [(100, 1, "search"), (101, 0, "acquisition")])
def test_pair_order_is_asserted(state_cycle, trig_sidx, message):
    events = Events()
    if state_cycle == 101:
        events.set(100, agc_freeze=1)
    events.set(state_cycle, agc_freeze=1, false_trig=1, trig_sidx=trig_sidx)
    with pytest.raises(framer.ContractError, match=message):
        events.run()


def test_sync_failure_releases_one_cycle_after_the_decision():
    events = Events(3000).set(100, agc_freeze=1).set(400, fall_valid=1)
    model, result = events.set(2000, dec_valid=1, dec_ok=0).run()
    print(f"strobes {gain(result)}, states {result.states}")
    assert gain(result) == ([100], [2001])
    assert result.strobes["rearm"] == [2001]


def test_packet_end_releases_with_the_rearm():
    start = 1000
    events = Events(4000).set(100, agc_freeze=1).set(400, fall_valid=1)
    model, result = events.set(1200, dec_valid=1, dec_ok=1, dec_start=start).run()
    print(f"strobes {gain(result)}, rearm {result.strobes['rearm']}, states {result.states}")
    assert result.strobes["rearm"] and gain(result) == ([100], result.strobes["rearm"])


@pytest.mark.parametrize("phase", ["acquisition", "fine search", "run"])
def test_disable_releases_one_cycle_after_the_sequencer_sees_it(phase):
    events = Events(4000).set(100, agc_freeze=1)
    clear = {"acquisition": 300, "fine search": 800, "run": 1250}[phase]
    events.set(400, fall_valid=1).set(1200, dec_valid=1, dec_ok=1, dec_start=1000)
    events.set(clear, enable=0)
    model, result = events.run()
    print(f"strobes {gain(result)}, abort {result.strobes['seq_abort']}, states {result.states}")
    assert gain(result) == ([100], [clear + 1])
    assert result.strobes["seq_abort"] == [clear + 1]


def test_disable_with_a_false_trigger_in_acquisition_releases_at_once():
    model, result = Events().set(100, agc_freeze=1).set(300, false_trig=1, enable=0).run()
    print(f"strobes {gain(result)}")
    assert gain(result) == ([100], [300])
    assert result.strobes["stat_false_trig"] == []


def test_trigger_as_the_disable_is_seen_is_strobed_and_not_counted():
    model, result = Events().set(300, agc_freeze=1, enable=0).run()
    print(f"strobes {gain(result)}, detections {result.strobes['stat_detect']}")
    assert gain(result) == ([300], [301])
    assert result.strobes["stat_detect"] == []


def test_disable_with_a_release_owed_gives_it_in_the_same_cycle():
    model, result = Events().set(100, agc_freeze=1, false_trig=1).set(101, enable=0).run()
    print(f"strobes {gain(result)}")
    assert gain(result) == ([100], [101])


def test_reset_drops_the_frozen_level():
    events = Events().set(100, agc_freeze=1).set(150, rst_n=0)
    model, result = events.set(300, agc_freeze=1).run()
    print(f"strobes {gain(result)}, states {result.states}")
    assert gain(result) == ([100, 300], [])


# Transaction-level receiver

def noise_capture(seed, count=5000):
    rng = named_rng(seed)
    parts = rng.standard_normal((2, 1, count)) * NOISE_RMS
    quiet = np.zeros((1, 1024), complex)
    return np.concatenate([np.array([channel.quantize(parts[0, 0] + 1j * parts[1, 0])]), quiet], axis=1)


def noise_config(hold, acc_len, plateau_frac=4):
    config = rx.RxConfig(num_data=1)
    config.ant_mask = 1
    config.detect.plateau_frac = plateau_frac
    config.detect.plateau_hold = hold
    config.detect.acc_len = acc_len
    config.detect.confirm_frac = 20
    config.detect.fall_timeout = 1152
    return config


def alternate(trace):
    names = [name for _, name in trace.strobes()]
    cycles = [cycle for cycle, _ in trace.strobes()]
    return (all(name == ("agc_freeze" if n % 2 == 0 else "agc_release") for n, name in enumerate(names))
            and len(set(cycles)) == len(cycles))


@pytest.fixture(scope="module")
def tables():
    return air.make_tables()


@pytest.mark.parametrize("hold,acc_len", list(itertools.product(range(4), range(4))))
def test_receiver_follows_every_short_setting(tables, hold, acc_len):
    result = rx.receive(noise_capture(f"model/strobes/{hold}/{acc_len}"), tables, noise_config(hold, acc_len))
    trace = result.gain
    kinds = [kind for kind, _ in result.events]
    print(f"hold {hold} acc_len {acc_len}: {trace.detections} detections, {trace.false_triggers} false, "
          f"pairs { {kind: len(cycles) for kind, cycles in trace.pairs.items()} }")
    assert trace.error is None
    assert trace.detections == kinds.count("agc_freeze") and trace.false_triggers == kinds.count("false_trig")
    assert trace.sync_failures == kinds.count("sync_fail")
    assert trace.detections > 0 and alternate(trace)
    assert len(trace.freezes) == trace.detections - len(trace.pairs["owed"]) - len(trace.pairs["false_then_trigger"])


def test_short_settings_meet_every_pair(tables):
    seen = {kind: 0 for kind in strobes.PAIR_KINDS}
    for hold, acc_len in [(1, 512), (2, 512), (1, 1)]:
        trace = rx.receive(noise_capture(f"model/strobes/pairs/{hold}/{acc_len}"), tables,
                           noise_config(hold, acc_len)).gain
        for kind, cycles in trace.pairs.items():
            seen[kind] += len(cycles)
    print(f"pairs {seen}")
    assert all(seen.values())


def test_abandoned_trigger_then_trigger_keeps_the_gain_frozen(tables):
    trace = rx.receive(noise_capture("model/strobes/owed"), tables, noise_config(2, 512)).gain
    owed = [cycle for cycle in trace.pairs["owed"] if cycle - 1 in trace.pairs["abandoned"]]
    print(f"owed after an abandoned trigger in cycles {owed}")
    assert owed
    for cycle in owed:
        assert cycle - 1 in trace.freezes and cycle not in trace.freezes + trace.releases
        assert cycle not in trace.pairs["abandoned"] or cycle + 1 in trace.releases


def cycle_level(result, config, count):
    """The receiver's detector events and decisions fed to the cycle-level sequencer, one Inputs per cycle."""
    last = max([packet.rearm or 0 for packet in result.packets] + [count // 2]) + 40
    inputs = [framer.Inputs(num_data=config.num_data, backoff=config.timing.backoff, cp_long=config.cp_long)
              for _ in range(last)]
    for cycle in range(rx.INPUT_LATENCY, min(last, count // 2 + rx.INPUT_LATENCY)):
        inputs[cycle].smp_valid, inputs[cycle].smp_pidx = 1, (cycle - rx.INPUT_LATENCY) % framer.PIDX_MOD
    for kind, sample in result.events:
        if kind == "fall_valid":
            sample += max(1, config.detect.plateau_hold) - 1
        if kind not in ("agc_freeze", "false_trig", "fall_valid"):
            continue
        item = inputs[rx.smp_cycle(sample) + strobes.EVENT_LATENCY]
        setattr(item, kind, 1)
        if kind == "agc_freeze":
            item.trig_sidx = sample & 1
    for packet in result.packets:
        item = inputs[packet.decided]
        item.dec_valid, item.dec_ok, item.dec_start = 1, int(packet.decision.ok), packet.decision.start
    return inputs


@pytest.mark.parametrize("hold,acc_len,seed", [(1, 64, "model/strobes/packets/1"), (2, 2, "model/strobes/packets/2"),
                                               (0, 0, "model/strobes/packets/3")])
def test_both_levels_agree_on_noise_and_packets(tables, hold, acc_len, seed):
    config = noise_config(hold, acc_len, plateau_frac=128 if hold == 1 else 4)
    rows = []
    for index in range(3):
        sent = air.transmit(tables, 1, seed=seed, packet=index, lead=1500)
        rows.append(channel.receive(sent, num_ant=1, profile="indoor", snr_db=6.0 + 4 * index, offset_hz=1e6,
                                    seed=seed, index=index).samples)
    rows.append(np.zeros((1, 2048), complex))
    samples = np.concatenate(rows, axis=1)
    result = rx.receive(samples, tables, config)
    trace = result.gain
    assert trace.error is None
    cycles = framer.Model(lambda pidx: (0, 0)).run(cycle_level(result, config, samples.shape[1]))
    print(f"transaction level: freezes {trace.freezes[:8]}, releases {trace.releases[:8]}, "
          f"{sum(p.decision.ok for p in result.packets)} packets, pairs "
          f"{ {kind: len(c) for kind, c in trace.pairs.items()} }")
    print(f"cycle level: freezes {cycles.strobes['agc_freeze'][:8]}, releases {cycles.strobes['agc_release'][:8]}, "
          f"rearm {cycles.strobes['rearm']}")
    assert cycles.strobes["agc_freeze"] == trace.freezes
    assert cycles.strobes["agc_release"] == trace.releases
    assert len(cycles.strobes["stat_detect"]) == trace.detections
    assert len(cycles.strobes["stat_false_trig"]) == trace.false_triggers
    assert len(cycles.strobes["stat_sync_fail"]) == trace.sync_failures
    assert sum(p.decision.ok for p in result.packets) >= 1
