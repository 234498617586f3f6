"""Packet detector tests against the reference model and floating-point truth."""

import dataclasses
import os

import cocotb
import numpy as np

from ck_model import air, channel, detect, measure
from ck_model.seeds import named_rng
from unit_port import play_words

NUM_ANT = int(os.environ.get("CK_NUM_ANT", "1"))
RESET_CYCLES = 4
COEF_AT = 66
PAIR_W = 48
DATA_AT = COEF_AT + 256
EVENT_LATENCY = 22
ACQ_LATENCY = 44
ARM_DROP_OFFSETS = range(-1, EVENT_LATENCY + 2)
SETTING_LEAD = 18
LIVE_CHANGES = (("plateau_hold", 32, 1), ("plateau_hold", 1, 32), ("acc_len", 512, 1), ("acc_len", 1, 512),
                ("fall_timeout", 1152, 600))
LIVE_OFFSETS = (-1, 0, 1)
SAMPLE_RATE = air.SAMPLE_RATE
SPACING = air.SUBCARRIER_SPACING
SIDX_MOD = 1 << 16
TABLES = air.make_tables()
SETTINGS = detect.DetectSettings()


class Stream:
    """Antenna samples with the cycles that carry them and the control levels."""

    def __init__(self, settings=SETTINGS, coef=TABLES.short_coef):
        self.settings = settings
        self.coef = np.asarray(coef)
        self.samples = np.zeros((NUM_ANT, 0), complex)
        self.rearm_samples = set()
        self.disarmed = []
        self.changes = []

    def append(self, samples):
        samples = np.atleast_2d(samples)
        if len(samples) == 1 and NUM_ANT > 1:
            samples = np.repeat(samples, NUM_ANT, axis=0)
        self.samples = np.concatenate([self.samples, samples[:NUM_ANT]], axis=1)

    def noise(self, count, rms, rng):
        values = rms / np.sqrt(2) * (rng.standard_normal((NUM_ANT, count))
                                     + 1j * rng.standard_normal((NUM_ANT, count)))
        self.append(channel.quantize(values))

    def rearm_here(self):
        n = self.samples.shape[1]
        self.rearm_samples.add(n + n % 2)

    def disarm(self, first, last):
        self.disarmed.append((first - first % 2, last - last % 2))

    def change(self, cycle, settings):
        """Present new settings on par from this cycle on."""
        self.changes.append((cycle, settings))
        self.changes.sort(key=lambda change: change[0])

    def settings_at(self, cycle):
        current = self.settings
        for first, settings in self.changes:
            if first <= cycle:
                current = settings
        return current

    def arm_levels(self):
        levels = np.ones(self.length, dtype=bool)
        for first, last in self.disarmed:
            levels[first:last] = False
        return levels

    @property
    def length(self):
        return self.samples.shape[1] - self.samples.shape[1] % 2


def settings_word(settings, coef):
    """The settings and short sequence fields of a stimulus word."""
    word = (settings.plateau_frac << 19) | (settings.plateau_hold << 27) | (settings.acc_len << 35)
    word |= (settings.confirm_frac << 46) | (settings.fall_timeout << 54)
    return word | coef << COEF_AT


def pack(stream, gaps=None, reset_pair=None):
    """Stimulus words, one per cycle, and the cycle that carries each pair."""
    coef = 0
    for k in range(64):
        for c in range(2):
            coef |= int(stream.coef[k, c]) << (k * 4 + c * 2)
    words = {}

    def header_at(cycle):
        settings = stream.settings_at(cycle)
        key = dataclasses.astuple(settings)
        if key not in words:
            words[key] = settings_word(settings, coef)
        return words[key]

    re = np.real(stream.samples).astype(np.int64) & 0xFFF
    im = np.imag(stream.samples).astype(np.int64) & 0xFFF
    lines = [format(header_at(0), "x")] * RESET_CYCLES
    pair_cycle = []
    rearm_pairs = {n // 2 for n in stream.rearm_samples}
    arm_levels = stream.arm_levels()
    rng = np.random.default_rng(5)
    pair = 0
    cycle = 0
    reset_cycle = None
    while pair < stream.length // 2:
        if pair == reset_pair and reset_cycle is None:
            reset_cycle = cycle
            lines += [format(header_at(cycle + i), "x") for i in range(RESET_CYCLES)]
            cycle += RESET_CYCLES
        word = header_at(cycle) | 1 | (1 << 17)
        if gaps and rng.random() < gaps:
            lines.append(format(word, "x"))
            cycle += 1
            continue
        word |= 2 | (pair << 2)
        if not arm_levels[2 * pair]:
            word &= ~(1 << 17)
        if pair in rearm_pairs:
            word |= 1 << 18
        for a in range(NUM_ANT):
            for j in range(2):
                n = 2 * pair + j
                word |= (int(re[a, n]) | (int(im[a, n]) << 12)) << (DATA_AT + a * PAIR_W + j * 24)
        lines.append(format(word, "x"))
        pair_cycle.append(cycle)
        pair += 1
        cycle += 1
    for i in range(ACQ_LATENCY + 8):
        lines.append(format(header_at(cycle + i) | 1 | (1 << 17), "x"))
    return lines, pair_cycle, reset_cycle


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def rtl_events(lines):
    events = []
    for index, line in enumerate(lines[RESET_CYCLES:]):
        flags = line[-2:].lower()
        assert "x" not in flags, f"unknown strobe in cycle {index}: {line}"
        flags = int(flags, 16)
        if not flags:
            continue
        assert "x" not in line.lower(), f"unknown event field in cycle {index}: {line}"
        word = int(line, 16)
        angle = signed(word >> 8, 16)
        incr = signed(word >> 24, 32)
        trig = (word >> 56) & 0xFFFF
        fall = (word >> 72) & 0xFFFF
        if flags & 1:
            events.append((index, "agc_freeze", trig))
        if flags & 2:
            events.append((index, "false_trig", None))
        if flags & 4:
            events.append((index, "acq_valid", (angle, incr)))
        if flags & 8:
            events.append((index, "fall_valid", fall))
    return events


def disarmed_cycles(stream, pair_cycle):
    """Cycles that present a pair with arm low, in order."""
    levels = stream.arm_levels()
    return np.array([cycle for pair, cycle in enumerate(pair_cycle) if not levels[2 * pair]], np.int64)


def armed_through(cycle, latency, low_cycles):
    """Whether arm stays high from the cycle of a pair until its event leaves."""
    position = np.searchsorted(low_cycles, cycle)
    return position == len(low_cycles) or low_cycles[position] > cycle + latency


def expected_events(found, pair_cycle, first=0, low_cycles=()):
    """Output cycle and value of every model strobe, for samples counted from first.

    A strobe is lost when arm is low in any cycle from its pair's to its own.
    """
    low_cycles = np.asarray(low_cycles, np.int64)
    latency = {"agc_freeze": EVENT_LATENCY, "false_trig": EVENT_LATENCY, "fall_valid": EVENT_LATENCY,
               "acq_valid": ACQ_LATENCY}
    events = []
    for event in found.events:
        cycle = pair_cycle[(event.strobe + first) // 2]
        if not armed_through(cycle, latency[event.kind], low_cycles):
            continue
        out = cycle + latency[event.kind]
        if event.kind in ("agc_freeze", "fall_valid"):
            events.append((out, event.kind, (event.sample + first) % SIDX_MOD))
        elif event.kind == "false_trig":
            events.append((out, event.kind, None))
        else:
            events.append((out, event.kind, event.value))
    return sorted(events, key=lambda e: (e[0], e[1]))


def count_changes(stream, pair_cycle, first=0):
    """Each settings change as the first sample, counted from first, whose counts take it.

    A count takes the settings presented SETTING_LEAD cycles after the pair
    of the sample that starts it.
    """
    reach = np.asarray(pair_cycle, np.int64) + SETTING_LEAD
    changes = []
    for cycle, settings in stream.changes:
        pair = int(np.searchsorted(reach, cycle))
        changes.append((max(0, 2 * pair - first), settings))
    return changes


def model_events(stream, first, last, pair_cycle):
    """Reference model run over samples first to last (a fresh start at first) and its strobes as output cycles."""
    samples = stream.samples[:, first:last]
    rearm = {n - first for n in stream.rearm_samples if first <= n < last}
    met = detect.metrics(samples, stream.coef, stream.settings)
    found = detect.run(samples, stream.coef, stream.settings, arm=stream.arm_levels()[first:last],
                       rearm=rearm, met=met, changes=count_changes(stream, pair_cycle, first))
    low_cycles = disarmed_cycles(stream, pair_cycle)
    return met, found, expected_events(found, pair_cycle, first, low_cycles)


def check_decisions(name, out, met):
    """Compare the per-sample plateau and confirm decisions with the model."""
    pair = 0
    for cycle, line in enumerate(out[RESET_CYCLES:]):
        control = line[-24].lower()
        assert control != "x", f"{name}: decision valid unknown in cycle {cycle}"
        if not int(control, 16) & 1:
            continue
        decisions = int(line[-23], 16)
        for j in range(2):
            n = 2 * pair + j
            plateau = bool(decisions >> j & 1)
            confirm = bool(decisions >> (2 + j) & 1)
            assert plateau == bool(met.plateau[n]), f"{name}: plateau of sample {n} differs"
            assert confirm == bool(met.confirm[n]), f"{name}: confirm of sample {n} differs"
        pair += 1
    assert 2 * pair == len(met.plateau), f"{name}: {pair} decision pairs for {len(met.plateau)} samples"
    return int(np.sum(met.plateau)), int(np.sum(met.confirm))


async def run_stream(dut, name, stream, gaps=None):
    lines, pair_cycle, _ = pack(stream, gaps)
    dut._log.info("%s: %d samples", name, stream.length)
    out = await play_words(dut, os.environ["CK_BUILD_DIR"], "detect", name, lines)
    met, found, expected = model_events(stream, 0, stream.length, pair_cycle)
    plateaus, confirms = check_decisions(name, out, met)
    dut._log.info("%s: %d plateau and %d confirm decisions bit-exact over %d samples", name,
                  plateaus, confirms, stream.length)
    got = sorted(rtl_events(out), key=lambda e: (e[0], e[1]))
    for event in got[:12]:
        dut._log.info("%s: cycle %d %s %s", name, event[0], event[1], event[2])
    assert got == expected, f"{name}: events differ\n got      {got}\n expected {expected}"
    dut._log.info("%s: %d events bit-exact", name, len(got))
    return found


def offset_of(incr):
    return -incr / 2 ** 32 * SAMPLE_RATE


def packet_samples(offset_hz, snr_db, index, lead, tail, gain=1.0, num_data=1):
    packet = air.transmit(TABLES, num_data, lead=lead, tail=tail, packet=index)
    capture = channel.receive(packet, num_ant=NUM_ANT, snr_db=snr_db, offset_hz=offset_hz,
                              index=index, gain=gain)
    return packet, capture.samples


def acquisitions(found):
    return [e for e in found.events if e.kind == "acq_valid"]


def kinds_of(found):
    return [e.kind for e in found.events]


@cocotb.test()
async def packet_in_noise(dut):
    """A preamble at 10 dB with a 3.1 MHz offset is found, estimated and its plateau fall reported."""
    stream = Stream()
    packet, samples = packet_samples(3.1e6, 10.0, 1, lead=700, tail=200)
    stream.append(samples)
    found = await run_stream(dut, "packet in noise", stream)
    kinds = kinds_of(found)
    assert kinds == ["agc_freeze", "acq_valid", "fall_valid"], f"packet in noise: events {kinds}"
    estimate = offset_of(acquisitions(found)[0].value[1])
    error = estimate - 3.1e6
    dut._log.info("packet in noise: estimate %.1f kHz, error %.1f kHz", estimate / 1e3, error / 1e3)
    assert abs(error) < 3 * 0.02 * SPACING, f"packet in noise: frequency error {error:.0f} Hz"
    fall = [e for e in found.events if e.kind == "fall_valid"][0].sample
    short_end = packet.ls1_start
    dut._log.info("packet in noise: fall at %d, short section ends at %d", fall, short_end)
    assert short_end <= fall <= short_end + 64, "packet in noise: fall outside the first prefix"


@cocotb.test()
async def false_triggers_then_packet(dut):
    """A tone fails the confirm, a cut preamble loses its plateau, then a packet is acquired."""
    rng = named_rng("detect/false", 0)
    stream = Stream()
    noise_rms = air.DEFAULT_RMS * 10 ** (-10 / 20)
    stream.noise(400, noise_rms, rng)

    # Add a tone burst
    n = np.arange(1400)
    tone = air.DEFAULT_RMS * np.exp(2j * np.pi * 0.0137 * n)
    tone += noise_rms / np.sqrt(2) * (rng.standard_normal(len(n)) + 1j * rng.standard_normal(len(n)))
    stream.append(channel.quantize(tone))
    stream.noise(300, noise_rms, rng)

    # Add a preamble cut after 300 samples
    cut, cut_samples = packet_samples(-2.0e6, 10.0, 2, lead=0, tail=0)
    stream.append(cut_samples[:, :300])
    stream.noise(400, noise_rms, rng)

    # Add a whole packet
    _, samples = packet_samples(-2.0e6, 10.0, 3, lead=0, tail=200)
    stream.append(samples)
    found = await run_stream(dut, "false then packet", stream, gaps=0.1)
    kinds = kinds_of(found)
    dut._log.info("false then packet: model events %s", kinds)
    assert kinds.count("false_trig") >= 2, "false then packet: fewer than two false triggers"
    assert kinds[-3:] == ["agc_freeze", "acq_valid", "fall_valid"], "false then packet: packet not acquired last"
    estimate = offset_of(acquisitions(found)[-1].value[1])
    dut._log.info("false then packet: estimate %.1f kHz", estimate / 1e3)
    assert abs(estimate + 2.0e6) < 3 * 0.02 * SPACING, "false then packet: frequency error"


@cocotb.test()
async def offset_at_wrap_edge(dut):
    """Offsets of plus and minus 8.98 MHz complete without a hang; the estimates are reported."""
    rng = named_rng("detect/wrap", 0)
    stream = Stream()
    noise_rms = air.DEFAULT_RMS * 10 ** (-10 / 20)
    for index, offset in enumerate((8.98e6, -8.98e6)):
        stream.noise(300, noise_rms, rng)
        if index:
            stream.rearm_here()
        _, samples = packet_samples(offset, 10.0, 10 + index, lead=0, tail=0)
        stream.append(samples)
    stream.noise(300, noise_rms, rng)
    found = await run_stream(dut, "wrap edge", stream)
    kinds = kinds_of(found)
    assert kinds == ["agc_freeze", "acq_valid", "fall_valid"] * 2, f"wrap edge: events {kinds}"
    for offset, event in zip((8.98e6, -8.98e6), acquisitions(found)):
        estimate = offset_of(event.value[1])
        wrapped = abs(estimate - offset) > SAMPLE_RATE / 128
        dut._log.info("wrap edge: offset %.2f MHz estimated %.3f MHz (%s)", offset / 1e6,
                      estimate / 1e6, "wrapped" if wrapped else "resolved")


@cocotb.test()
async def timeout_arm_and_rearm(dut):
    """A short fall timeout abandons an acquired trigger, arm low drops one in flight, rearm outside done is ignored."""
    rng = named_rng("detect/control", 0)
    settings = detect.DetectSettings(fall_timeout=700)
    stream = Stream(settings)
    noise_rms = air.DEFAULT_RMS * 10 ** (-10 / 20)
    stream.noise(300, noise_rms, rng)
    _, samples = packet_samples(0.5e6, 10.0, 20, lead=0, tail=0)
    start = stream.samples.shape[1]
    stream.append(samples)
    stream.rearm_samples.add(start + 400)

    # Drop the arm level during the second packet's accumulation
    stream.noise(300, noise_rms, rng)
    start = stream.samples.shape[1]
    _, samples = packet_samples(0.5e6, 10.0, 21, lead=0, tail=0)
    stream.append(samples)
    stream.disarm(start + 600, start + 700)
    stream.noise(200, noise_rms, rng)
    found = await run_stream(dut, "control", stream)
    kinds = kinds_of(found)
    dut._log.info("control: model events %s", kinds)
    assert "false_trig" in kinds[:4] and kinds[1] == "acq_valid", "control: fall timeout not taken after acquisition"
    assert "fall_valid" not in kinds, "control: a fall was reported despite the timeout"
    assert kinds.count("acq_valid") == 1, "control: an acquisition survived the arm level going low"


def arm_drop_stream(width, rng):
    """Packets and cut preambles, each with arm dropped for width cycles at one offset after an event's pair."""
    stream = Stream()
    noise_rms = air.DEFAULT_RMS * 10 ** (-10 / 20)
    targets = []

    # Lay out one packet and one cut preamble per offset
    for index, offset in enumerate(ARM_DROP_OFFSETS):
        stream.noise(200, noise_rms, rng)
        first = stream.samples.shape[1]
        _, samples = packet_samples(1.0e6, 10.0, 50 + index, lead=0, tail=0, num_data=0)
        stream.append(samples[:, :1300])
        last = stream.samples.shape[1]
        targets += [("agc_freeze", first, last, offset), ("fall_valid", first, last, offset)]
        stream.rearm_here()
        stream.noise(200, noise_rms, rng)
        first = stream.samples.shape[1]
        _, samples = packet_samples(-1.0e6, 10.0, 80 + index, lead=0, tail=0)
        stream.append(samples[:, :300])
        targets.append(("false_trig", first, first + 500, offset))
    stream.noise(200, noise_rms, rng)

    # Drop arm after each target event in turn, as the model places it
    met = detect.metrics(stream.samples, stream.coef, stream.settings)
    drops = []
    for kind, first, last, offset in targets:
        found = detect.run(stream.samples, stream.coef, stream.settings, arm=stream.arm_levels(),
                           rearm=stream.rearm_samples, met=met)
        event = next((e for e in found.events if e.kind == kind and first <= e.strobe < last), None)
        assert event is not None, f"arm drop: no {kind} in samples {first} to {last}"
        pair = event.strobe // 2
        stream.disarm(2 * (pair + offset), 2 * (pair + offset + width))
        drops.append((kind, pair, pair + offset))
    return stream, drops


@cocotb.test()
async def arm_drop_before_events(dut):
    """Arm low for one or two cycles while an event is in flight drops it, and the search restarts at the next armed pair."""
    rng = named_rng("detect/arm_drop", 0)
    for width in (1, 2):
        name = f"arm drop {width}"
        stream, drops = arm_drop_stream(width, rng)
        found = await run_stream(dut, name, stream)

        # Check that the sweep drops every event in flight and keeps the rest
        _, pair_cycle, _ = pack(stream)
        _, _, expected = model_events(stream, 0, stream.length, pair_cycle)
        kept = {(kind, cycle) for cycle, kind, _ in expected}
        for kind, pair, low in drops:
            if low < pair:
                continue
            lost = (kind, pair_cycle[pair] + EVENT_LATENCY) not in kept
            assert lost == (low <= pair + EVENT_LATENCY), \
                f"{name}: {kind} of pair {pair} with arm low at pair {low} is {'lost' if lost else 'kept'}"

        # Check that a trigger dropped in flight is followed by a new search
        retriggers = 0
        for kind, pair, low in drops:
            if kind != "agc_freeze" or low < pair:
                continue
            resume = 2 * (low + width)
            later = [e.sample for e in found.events if e.kind == "agc_freeze" and e.sample >= resume]
            assert later and later[0] - resume < 200, f"{name}: no trigger after arm returned at sample {resume}"
            retriggers += 1
        dut._log.info("%s: %d drops, %d searches resumed inside a preamble, %d of %d model events kept",
                      name, len(drops), retriggers, len(expected), len(found.events))


@cocotb.test()
async def short_counts(dut):
    """Hold, length and timeout of one to three samples, where both samples of a pair decide."""
    rng = named_rng("detect/short", 0)
    noise_rms = air.DEFAULT_RMS * 10 ** (-10 / 20)
    for hold, length, timeout in ((1, 1, 1), (2, 2, 3), (1, 3, 2), (3, 1, 0), (1, 2, 4095), (2, 1, 4095)):
        settings = detect.DetectSettings(plateau_frac=90, plateau_hold=hold, acc_len=length,
                                  confirm_frac=0, fall_timeout=timeout)
        stream = Stream(settings)
        stream.noise(200, noise_rms, rng)
        _, samples = packet_samples(0.7e6, 5.0, 40 + hold, lead=0, tail=0, num_data=0)
        stream.append(samples[:, :1400])
        for index in range(0, 1600, 150):
            stream.rearm_samples.add(index)
        stream.noise(200, noise_rms, rng)
        name = f"counts {hold} {length} {timeout}"
        found = await run_stream(dut, name, stream)
        kinds = kinds_of(found)
        dut._log.info("%s: %d triggers, %d false, %d acquisitions, %d falls", name,
                      kinds.count("agc_freeze"), kinds.count("false_trig"), kinds.count("acq_valid"),
                      kinds.count("fall_valid"))
        if timeout < 100:
            assert kinds.count("agc_freeze") > 2, f"{name}: too few triggers to exercise the control"
        else:
            assert kinds[-1] == "fall_valid", f"{name}: the packet's plateau fall was not reported"


@cocotb.test()
async def trigger_after_unconfirmed_end(dut):
    """A trigger on the second sample of a pair whose first sample ended an unconfirmed accumulation sums from empty."""
    noise_rms = air.DEFAULT_RMS * 10 ** (-10 / 20)
    for length in (1, 2, 3):
        settings = detect.DetectSettings(plateau_frac=4, plateau_hold=1, acc_len=length, confirm_frac=20)
        stream = Stream(settings)
        stream.noise(3000, noise_rms, named_rng("detect/stale", 0))
        stream.rearm_samples.update(range(0, 3000, 100))

        # Find acquisitions whose trigger follows an accumulation that ended on the plateau without a confirm
        met = detect.metrics(stream.samples, stream.coef, settings)
        found = detect.run(stream.samples, stream.coef, settings, rearm=stream.rearm_samples, met=met)
        unconfirmed = {e.sample for e in found.events if e.kind == "false_trig" and met.plateau[e.sample]}
        cases = [a.trigger for a in found.acquisitions if a.trigger % 2 == 1 and a.trigger - 1 in unconfirmed]
        name = f"unconfirmed end {length}"
        dut._log.info("%s: model acquisitions triggered right after an unconfirmed end at samples %s", name, cases)
        assert cases, f"{name}: the stimulus gives no trigger right after an unconfirmed end in one pair"
        await run_stream(dut, name, stream)



def count_starts(kind, found, plateau, first, last):
    """Samples from first to last at which a count of the named setting starts."""
    if kind == "plateau_hold":
        index = np.arange(first, last - 1)
        return [int(n) for n in index[~plateau[index] & plateau[index + 1]]]
    return [e.sample for e in found.events if e.kind == "agc_freeze" and first <= e.sample < last]


def live_stream(base, packets, rng):
    """Segments that each change one count setting live near the start of one count.

    Each segment presents the old value from its first pair on, and the new
    value at an offset from the cycle whose settings the chosen count takes.
    The count is one whose events differ between the two values, at a sample
    of the wanted position in its pair.
    """
    stream = Stream(base)
    noise_rms = air.DEFAULT_RMS * 10 ** (-10 / 20)
    plans = []
    index = 0
    for kind, old, new in LIVE_CHANGES:
        if not packets and kind == "fall_timeout":
            continue
        for position in (0, 1):
            for offset in LIVE_OFFSETS:
                index += 1
                new_settings = dataclasses.replace(base, **{kind: new})
                for pad in range(16):
                    # Lay out the segment with the old value in force
                    kept = (stream.samples, set(stream.rearm_samples), list(stream.changes))
                    first = stream.samples.shape[1]
                    stream.rearm_here()
                    stream.change(first // 2, dataclasses.replace(base, **{kind: old}))
                    stream.noise(200 + pad, noise_rms, rng)
                    if packets:
                        _, samples = packet_samples(0.8e6, 10.0, 200 + index, lead=0, tail=0, num_data=0)
                        stream.append(samples[:, :1300])
                        stream.noise(200, noise_rms, rng)
                    else:
                        stream.noise(600, noise_rms, rng)
                    last = stream.length

                    # Pick a count whose events the new value changes
                    met = detect.metrics(stream.samples[:, :last], stream.coef, stream.settings)
                    pair_cycle = list(range(last // 2))
                    changes = count_changes(stream, pair_cycle)
                    run = dict(arm=stream.arm_levels(), rearm=stream.rearm_samples, met=met)
                    found = detect.run(None, stream.coef, stream.settings, changes=changes, **run)
                    chosen = None
                    for start in count_starts(kind, found, met.plateau, first + 100, last - 300):
                        if start % 2 != position:
                            continue
                        pair = start // 2
                        taken = detect.run(None, stream.coef, stream.settings,
                                           changes=changes + [(2 * pair, new_settings)], **run)
                        missed = detect.run(None, stream.coef, stream.settings,
                                            changes=changes + [(2 * pair + 2, new_settings)], **run)
                        if expected_events(taken, pair_cycle) != expected_events(missed, pair_cycle):
                            chosen = start
                            break
                    if chosen is not None:
                        break
                    stream.samples, stream.rearm_samples, stream.changes = kept
                assert chosen is not None, f"live settings: no count for {kind} {old} to {new} in segment {index}"

                # Present the new value near the cycle whose settings the count takes
                cycle = chosen // 2 + SETTING_LEAD + offset
                stream.change(cycle, new_settings)
                plans.append((kind, old, new, chosen, offset))
    return stream, plans


@cocotb.test()
async def live_settings_at_count_start(dut):
    """Hold, length and timeout changed live one cycle before, at and after a count starts, on packets and on noise."""
    rng = named_rng("detect/live", 0)
    streams = (("live packet", SETTINGS, True),
               ("live noise", dataclasses.replace(SETTINGS, plateau_frac=8, plateau_hold=2, confirm_frac=0), False))
    for name, base, packets in streams:
        stream, plans = live_stream(base, packets, rng)
        _, pair_cycle, _ = pack(stream)
        assert pair_cycle == list(range(len(pair_cycle))), f"{name}: the stream has input gaps"
        for kind, old, new, start, offset in plans:
            dut._log.info("%s: %s %d to %d at offset %+d from the count at sample %d", name, kind, old, new,
                          offset, start)
        found = await run_stream(dut, name, stream)
        kinds = kinds_of(found)
        dut._log.info("%s: %d settings changes, %d triggers, %d false, %d acquisitions, %d falls", name,
                      len(plans), kinds.count("agc_freeze"), kinds.count("false_trig"),
                      kinds.count("acq_valid"), kinds.count("fall_valid"))


@cocotb.test()
async def dense_channel_at_reset_confirm(dut):
    """A dense 48-sample channel at 30 dB misses the confirm at 40/256 and is acquired at the reset 20/256."""
    packet = air.transmit(TABLES, 1, lead=700, tail=200, seed="measure/payload", packet=2)
    capture = channel.receive(packet, num_ant=NUM_ANT, profile="dense", snr_db=30.0, seed="measure/evm/dense",
                              index=2)
    strict = detect.run(capture.samples, TABLES.short_coef, detect.DetectSettings(confirm_frac=40))
    dut._log.info("dense: events at confirm 40/256 %s", [(e.kind, e.sample) for e in strict.events])
    if NUM_ANT == 1:
        assert kinds_of(strict)[:2] == ["agc_freeze", "false_trig"], "dense: the old threshold acquires"
    stream = Stream(detect.DetectSettings(confirm_frac=measure.RESET_CONFIRM_FRAC))
    stream.append(capture.samples)
    found = await run_stream(dut, "dense", stream)
    kinds = kinds_of(found)
    assert kinds == ["agc_freeze", "acq_valid", "fall_valid"], f"dense: events {kinds}"
    fall = found.events[-1].sample
    dut._log.info("dense: fall at %d, short section ends at %d", fall, packet.ls1_start)
    assert packet.ls1_start <= fall <= packet.ls1_start + 96, "dense: fall outside the first prefix"


@cocotb.test()
async def saturated_input(dut):
    """A packet driven 12 dB into saturation is still acquired, bit-exact with the model."""
    stream = Stream()
    _, samples = packet_samples(1.0e6, 20.0, 4, lead=500, tail=200, gain=4.0)
    full = np.mean((np.abs(samples.real) >= 2047) | (np.abs(samples.imag) >= 2047))
    stream.append(samples)
    found = await run_stream(dut, "saturated", stream)
    kinds = kinds_of(found)
    dut._log.info("saturated: %.1f%% of samples at full scale, events %s", 100 * full, kinds)
    assert full > 0.05, "saturated: input not saturated"
    assert kinds == ["agc_freeze", "acq_valid", "fall_valid"], f"saturated: events {kinds}"
    estimate = offset_of(acquisitions(found)[0].value[1])
    assert abs(estimate - 1.0e6) < 3 * 0.02 * SPACING, "saturated: frequency error"


@cocotb.test()
async def reset_during_accumulation(dut):
    """A reset during an accumulation drops it; the detector starts empty and takes the next packet."""
    rng = named_rng("detect/reset", 0)
    stream = Stream()
    noise_rms = air.DEFAULT_RMS * 10 ** (-10 / 20)
    stream.noise(300, noise_rms, rng)
    _, samples = packet_samples(1.5e6, 10.0, 30, lead=0, tail=0)
    stream.append(samples[:, :700])
    reset_sample = stream.samples.shape[1]
    stream.noise(200, noise_rms, rng)
    _, samples = packet_samples(-1.5e6, 10.0, 31, lead=0, tail=100)
    stream.append(samples)
    lines, pair_cycle, reset_cycle = pack(stream, reset_pair=reset_sample // 2)
    out = await play_words(dut, os.environ["CK_BUILD_DIR"], "detect", "reset", lines)
    _, _, before = model_events(stream, 0, reset_sample, pair_cycle)
    _, _, after = model_events(stream, reset_sample, stream.length, pair_cycle)
    expected = [e for e in before if e[0] < reset_cycle] + after
    got = sorted(rtl_events(out), key=lambda e: (e[0], e[1]))
    for event in got:
        dut._log.info("reset: cycle %d %s %s", *event)
    assert got == expected, f"reset: events differ\n got      {got}\n expected {expected}"
    kinds = [e[1] for e in got]
    assert kinds[0] == "agc_freeze" and kinds[-3:] == ["agc_freeze", "acq_valid", "fall_valid"], f"reset: events {kinds}"
    assert kinds.count("acq_valid") == 1, "reset: the interrupted accumulation produced an estimate"


@cocotb.test()
async def coarse_frequency_target_in_model(dut):
    """RMS residual of the coarse estimate at 10 dB and plus or minus 8 MHz, in the bit-exact model."""
    limit = 0.02 * SPACING
    for offset in (8.0e6, -8.0e6, 0.0):
        errors = []
        misses = 0
        for index in range(40):
            packet = air.transmit(TABLES, 0, lead=300, tail=100, packet=100 + index)
            capture = channel.receive(packet, num_ant=NUM_ANT, snr_db=10.0, offset_hz=offset,
                                      index=100 + index)
            x = capture.samples
            found = acquisitions(detect.run(x, TABLES.short_coef, SETTINGS))
            if not found:
                misses += 1
                continue
            errors.append(offset_of(found[0].value[1]) - offset)
        rms = float(np.sqrt(np.mean(np.square(errors))))
        dut._log.info("model target: offset %.1f MHz, RMS residual %.1f kHz (limit %.1f), %d missed",
                      offset / 1e6, rms / 1e3, limit / 1e3, misses)
        assert misses == 0, f"model target: {misses} packets missed at {offset} Hz"
        assert rms < limit, f"model target: RMS residual {rms:.0f} Hz at {offset} Hz"
