"""Random packet sequences with settings committed between packets."""

import copy
from dataclasses import dataclass, field

import numpy as np

import top_packets as tp
import top_targets as tt
from top_checks import DRAIN_MARGIN, setting_words
from top_env import MAX_CYCLES, NUM_ANT, REGS

try:
    from ck_model import air, channel, chest, rx
    from ck_model.seeds import named_rng
except ImportError:
    air = channel = chest = rx = named_rng = None

PROFILES = ("awgn", "short", "indoor", "dense")
MODULATIONS = ("qpsk", "16qam", "64qam")
SNR_DB = (10.0, 30.0)
OFFSET_HZ = 8e6
PPM = 40.0
SLIP_PPM = 400.0
FIRST_LEAD = 300
LAST_TAIL = 300
LONGEST_GAP = 400

# Cycles from a trigger sample's pair to agc_freeze, and the margins kept around the
# detection that copies the committed set and the re-arm that returns to search
FREEZE_LATENCY = 22
AFTER_TRIGGER = 100
BEFORE_TRIGGER = 200
BEFORE_REARM = 64

# An APB access takes three cycles, so a staged word is planned at four
ACCESS_CYCLES = 4
COMMIT_CYCLES = 4 * ACCESS_CYCLES
READ_MARGIN = tt.READ_MARGIN


@dataclass
class PacketSpec:
    """What the air and the channel do to one packet."""
    profile: str
    snr_db: float
    offset_hz: float
    ppm: float
    modulation: str
    lead: int
    dead: tuple


@dataclass
class Event:
    """One APB action at a model cycle: a commit, a refused commit or a result read."""
    cycle: int
    kind: str
    config: object = None
    words: dict = field(default_factory=dict)
    latest: int = None
    earliest: int = None
    read: object = None
    label: str = ""


@dataclass
class Sequence:
    name: str
    configs: list
    specs: list
    samples: np.ndarray
    ready: object
    result: object = None
    events: list = field(default_factory=list)
    skipped_reads: list = field(default_factory=list)
    meets: list = field(default_factory=list)
    spare: object = None

    @property
    def cycles(self):
        return self.samples.shape[1] // 2


def require_model():
    tp.require_model()
    if named_rng is None:
        raise AssertionError("cannot draw random sequences: ck_model.seeds is not importable")


def build_mask():
    return (1 << NUM_ANT) - 1


def draw_mask(rng):
    if NUM_ANT == 1 or rng.random() < 0.4:
        return build_mask()
    return int(rng.integers(1, build_mask() + 1))


def draw_taps(rng, previous):
    """Smoothing windows: the previous ones, the reset ones, flat ones, or random ones summing to 1024."""
    pick = rng.random()
    if pick < 0.4 and previous is not None:
        return np.array(previous)
    if pick < 0.55:
        return chest.reset_taps()
    if pick < 0.75:
        return chest.flat_taps(int(rng.integers(0, chest.SMOOTH_HALF + 1)))
    taps = rng.integers(-120, 160, size=chest.reset_taps().shape)
    for s in range(taps.shape[0]):
        for h in range(taps.shape[1]):
            taps[s, h, 0] = 0
            taps[s, h, 0] = chest.TAP_ONE - 2 * taps[s, h, 1:h + 1].sum() - taps[s, h, h + 1:].sum()
    return taps


def near(rng, value, spread, low, high):
    return int(np.clip(value + rng.integers(-spread, spread + 1), low, high))


def accepted(config):
    """The commit check of the register specification."""
    timing = config.timing
    cp = 128 if config.cp_long else 64
    period = config.period
    return (config.num_data >= 1 and 0 < config.ant_mask <= build_mask() and 1 <= timing.nc <= 64
            and timing.tol <= 64 and timing.nc + timing.backoff <= cp + 1
            and 1 <= timing.search_len <= period - timing.nc - 2 * timing.tol
            and timing.search_len + timing.backoff + timing.tol <= period and -256 <= timing.search_offset <= 255)


def draw_settings(rng, detect, max_data, previous=None):
    """A packet setting set that the commit check accepts."""
    config = rx.RxConfig(cp_long=int(rng.integers(2)), num_data=int(rng.integers(1, max_data + 1)))
    config.detect = detect
    config.ant_mask = draw_mask(rng)
    cp = 128 if config.cp_long else 64
    period = config.period

    # Fine timing within the check's bounds, the search mostly covering the LS1 plateau
    timing = config.timing
    timing.nc = int(rng.integers(1, 65))
    timing.tol = int(rng.integers(0, 65))
    timing.backoff = int(rng.integers(0, cp + 2 - timing.nc))
    longest = min(period - timing.nc - 2 * timing.tol, period - timing.backoff - timing.tol)
    if rng.random() < 0.85:
        timing.search_offset = int(rng.integers(-96, 33))
        shortest = max(1, min(longest, cp + 64 - timing.search_offset))
        timing.search_len = int(rng.integers(shortest, longest + 1))
    else:
        timing.search_offset = int(rng.integers(-256, 256))
        timing.search_len = int(rng.integers(1, longest + 1))
    timing.ls2_peak_frac = int(rng.integers(16, 129)) if rng.random() < 0.9 else int(rng.integers(0, 256))

    # FFT schedule, mostly the reset one
    if rng.random() < 0.5:
        config.fft_shift = 0x155
    else:
        stages = rng.choice(9, size=int(rng.integers(4, 8)), replace=False)
        config.fft_shift = int(sum(1 << int(s) for s in stages))

    # Tracking near the reset gains, sometimes anywhere
    track = config.track
    spread = 15 if rng.random() < 0.15 else 1
    track.phase_gain = near(rng, 1, spread, 0, 15)
    track.freq_gain = near(rng, 3, spread, 0, 15)
    track.slope_gain = near(rng, 1, spread, 0, 15)
    track.rate_gain = near(rng, 4, spread, 0, 15)
    track.nco_en = int(rng.random() < 0.85)
    track.slip_en = int(rng.random() < 0.85)

    # Output scales
    config.eq.out_scale = int(rng.integers(16, 97)) if rng.random() < 0.9 else int(rng.integers(0, 256))
    config.eq.weight_scale = int(rng.integers(1, 65)) if rng.random() < 0.9 else int(rng.integers(0, 256))

    # Smoothing
    config.chest.smooth_en = int(rng.random() < 0.85)
    if rng.random() < 0.4:
        config.chest.smooth_thr = chest.RESET_THRESHOLDS
    else:
        config.chest.smooth_thr = tuple(int(v) for v in rng.integers(60000, 1 << 16, size=2))
    config.chest.smooth_taps = draw_taps(rng, None if previous is None else previous.chest.smooth_taps)
    assert accepted(config), f"drawn set breaks the commit check: {describe(config)}"
    return config


def refused_words(rng, staged):
    """One staged word that breaks a commit check whatever the other words hold."""
    choice = int(rng.integers(7))
    pkt = staged[REGS.REG_PKT]
    timing0 = staged[REGS.REG_TIMING0]
    timing1 = staged[REGS.REG_TIMING1]
    nc_field = 0x7F << REGS.TIMING0_NC_SHIFT
    len_field = 0x3FF << REGS.TIMING1_LEN_SHIFT
    if choice == 0:
        return "NUM_DATA 0", {REGS.REG_PKT: pkt & ~(0x3FF << REGS.PKT_NUM_DATA_SHIFT)}
    if choice == 1:
        mask = 0 if NUM_ANT == 4 or rng.random() < 0.5 else 1 << int(rng.integers(NUM_ANT, 4))
        return f"ANT_MASK {mask:#x}", {REGS.REG_PKT: pkt & ~(0xF << REGS.PKT_ANT_MASK_SHIFT)
                                       | mask << REGS.PKT_ANT_MASK_SHIFT}
    if choice == 2:
        nc = 0 if rng.random() < 0.5 else int(rng.integers(65, 128))
        return f"NC {nc}", {REGS.REG_TIMING0: timing0 & ~nc_field | nc << REGS.TIMING0_NC_SHIFT}
    if choice == 3:
        tol = int(rng.integers(65, 128))
        return f"TOL {tol}", {REGS.REG_TIMING0: timing0 & ~(0x7F << REGS.TIMING0_TOL_SHIFT)
                              | tol << REGS.TIMING0_TOL_SHIFT}
    if choice == 4:
        backoff = int(rng.integers(130, 256))
        return f"NC 64 and BACKOFF {backoff}", {
            REGS.REG_TIMING0: timing0 & ~nc_field & ~(0xFF << REGS.TIMING0_BACKOFF_SHIFT)
            | 64 << REGS.TIMING0_NC_SHIFT | backoff << REGS.TIMING0_BACKOFF_SHIFT}
    if choice == 5:
        length = 0 if rng.random() < 0.5 else int(rng.integers(641, 1024))
        return f"SEARCH_LEN {length}", {REGS.REG_TIMING1: timing1 & ~len_field | length << REGS.TIMING1_LEN_SHIFT}
    offset = int(rng.integers(256, 2048)) * (1 if rng.random() < 0.5 else -1)
    return f"SEARCH_OFFSET {offset}", {REGS.REG_TIMING1: timing1 & ~REGS.TIMING1_OFFSET_MASK
                                       | offset & REGS.TIMING1_OFFSET_MASK}


def draw_ppm(rng):
    """No sampling offset, one within 40 ppm, or now and then one large enough to slip in a long packet."""
    pick = rng.random()
    if pick < 0.15:
        return float(rng.uniform(-SLIP_PPM, SLIP_PPM))
    return float(rng.uniform(-PPM, PPM)) if pick < 0.45 else 0.0


def draw_spec(rng, first):
    lead = FIRST_LEAD if first else (0 if rng.random() < 0.5 else 2 * int(rng.integers(1, LONGEST_GAP // 2)))
    return PacketSpec(profile=str(rng.choice(PROFILES)), snr_db=float(rng.uniform(*SNR_DB)),
                      offset_hz=float(rng.uniform(-OFFSET_HZ, OFFSET_HZ)),
                      ppm=draw_ppm(rng),
                      modulation=str(rng.choice(MODULATIONS)), lead=lead, dead=())


def describe(config):
    t = config.timing
    k = config.track
    return (f"CP {128 if config.cp_long else 64}, {config.num_data} data, mask {config.ant_mask:#x}, "
            f"FFT {config.fft_shift:#05x}, Nc {t.nc}, back-off {t.backoff}, tol {t.tol}, offset {t.search_offset}, "
            f"length {t.search_len}, peak {t.ls2_peak_frac}, gains {k.phase_gain}/{k.freq_gain}/{k.slope_gain}/"
            f"{k.rate_gain}, NCO {k.nco_en}, slips {k.slip_en}, scales {config.eq.out_scale}/{config.eq.weight_scale}, "
            f"smoothing {config.chest.smooth_en} at {tuple(config.chest.smooth_thr)}")


def describe_spec(spec):
    return (f"{spec.profile}, {spec.snr_db:.1f} dB, {spec.offset_hz / 1e6:+.3f} MHz, {spec.ppm:+.1f} ppm, "
            f"{spec.modulation}, gap {spec.lead}, dead {list(spec.dead)}")


def build_sequence(tables, name, tables_seed="top/random", packets=(3, 5), max_data=4, first=0, count=None,
                   ready_random=None):
    """Draw the settings and packets of a named seed; first and count pick a run of its packets."""
    require_model()
    rng = named_rng(f"{tables_seed}/{name}")
    total = int(rng.integers(packets[0], packets[1] + 1))
    random_ready = rng.random() < 0.5 if ready_random is None else ready_random
    detect = tp.reset_config(1).detect
    configs = []
    specs = []
    meets = []
    spares = []
    previous = None
    for n in range(total):
        draw = named_rng(f"{tables_seed}/{name}", n + 1)
        config = draw_settings(draw, detect, max_data, previous)
        spec = draw_spec(draw, n == 0)
        if NUM_ANT > 1 and draw.random() < 0.5:
            spec.dead = tuple(a for a in range(NUM_ANT) if not config.ant_mask >> a & 1)

        # Place some commits against a detection: in its cycle the packet keeps the set before
        pick = draw.random()
        meet = None if n == 0 or meets[-1] == 0 else 0 if pick < 0.15 else -1 if pick < 0.3 else None
        spares.append(config)
        if n == 0:
            config.chest.smooth_taps = chest.reset_taps()
        elif meet == 0:
            config = copy.deepcopy(configs[-1])
        configs.append(config)
        specs.append(spec)
        meets.append(meet)
        previous = config
    stop = total if count is None else first + count
    sequence = captured_sequence(tables, name, tables_seed, configs[first:stop], specs[first:stop], first,
                                 random_ready)
    sequence.meets = [None] + meets[first + 1:stop]
    sequence.spare = spares[stop - 1]
    return sequence


def captured_sequence(tables, name, tables_seed, configs, specs, first, random_ready):
    """Pass every packet through its own channel and put the packets one after the other."""
    specs[0].lead = FIRST_LEAD
    rows = []
    for n, (config, spec) in enumerate(zip(configs, specs)):
        sent = air.transmit(tables, config.num_data, cp=128 if config.cp_long else 64, modulation=spec.modulation,
                            seed=f"{tables_seed}/{name}/payload", packet=first + n, lead=spec.lead,
                            tail=LAST_TAIL if n == len(configs) - 1 else 0)
        captured = channel.receive(sent, num_ant=NUM_ANT, profile=spec.profile, snr_db=spec.snr_db,
                                   offset_hz=spec.offset_hz, ppm=spec.ppm, seed=f"{tables_seed}/{name}/channel",
                                   index=first + n, dead=spec.dead)
        rows.append(captured.samples)
    samples = tp.even(np.concatenate(rows, axis=1))
    assert samples.shape[1] // 2 + DRAIN_MARGIN <= MAX_CYCLES, f"seed {name}: sequence too long for the harness"
    ready = None
    if random_ready:
        ready = tp.random_ready(samples.shape[1] // 2 + DRAIN_MARGIN, named_rng(f"{tables_seed}/{name}/ready"), 0.9)
    return Sequence(name=name, configs=configs, specs=specs, samples=samples, ready=ready)


def build_meeting(tables, name, count=2):
    """Packets of one frame format under two sets that differ elsewhere, for a commit placed at a detection."""
    require_model()
    rng = named_rng(f"top/random/{name}")
    detect = tp.reset_config(1).detect
    first = draw_settings(rng, detect, 2)
    while True:
        second = draw_settings(rng, detect, 2, first)
        second.cp_long = first.cp_long
        second.num_data = first.num_data
        if accepted(second):
            break
    specs = [draw_spec(rng, n == 0) for n in range(count)]
    specs[0].lead = FIRST_LEAD
    return captured_sequence(tables, name, "top/random", [first] + [second] * (count - 1), specs, 0, False)


def expect(sequence, tables):
    sequence.result = rx.receive_packets(sequence.samples, tables, sequence.configs, ready=sequence.ready)
    return sequence.result


def expected_view(sequence):
    """The model's delivered stream, strobes and counters in the form the packet checks use."""
    result = sequence.result
    return tp.Expected(beats=[beat for _, beat in result.stream], packets=result.packets, events=result.events,
                       configs=result.configs, cuts=result.cuts, stream=[beat for _, beat in result.stream])


def owners(result):
    """Packet number of each delivered beat, found by its arrival cycle at the symbol buffer."""
    arrival = {}
    for n, packet in enumerate(result.packets):
        for beat in packet.beats:
            arrival[beat["cycle"]] = n
    return [arrival[beat["cycle"]] for _, beat in result.stream]


def commit_windows(sequence):
    """Earliest and latest model cycle of the commit that packet n + 1 takes, for each acquisition n."""
    result = sequence.result
    windows = []
    for n, packet in enumerate(result.packets):
        config = result.configs[n]
        low = rx.smp_cycle(packet.trigger) + FREEZE_LATENCY + AFTER_TRIGGER
        if packet.decision.ok:
            end = packet.rearm
        else:
            end = tt.decision_cycle(packet, config) + 1
        following = n + 1 < len(sequence.configs) and sequence.configs[n + 1] or None
        later = result.packets[n + 1] if n + 1 < len(result.packets) else None

        # The search after the re-arm runs with the committed mask, so a new mask must be in force by then
        if later is not None and (following is None or following.ant_mask == config.ant_mask):
            high = rx.smp_cycle(later.trigger) - BEFORE_TRIGGER
        else:
            high = end - BEFORE_REARM
        windows.append((low, high))
    return windows


def register_windows(result):
    """Model cycles between which each result register holds each packet's value, None where it holds to the end.

    The decision words change at a decision and the coarse angle at an
    acquisition, the slip counts clear at the next decision, the residual and
    smoothing set change when the next estimate completes, and the exponent
    when the next packet's LS1 leaves the FFT.
    """
    acquisitions = tt.acquisition_cycles(result)
    decisions = [tt.decision_cycle(packet, config) for packet, config in zip(result.packets, result.configs)]
    corrections = [packet.corrections[0].cycle if packet.corrections else None for packet in result.packets]
    outputs = [packet.windows[0].issue + rx.WINDOW_LATENCY + rx.fft.LATENCY if packet.windows else None
               for packet in result.packets]

    def following(values, n):
        return next((value for value in values[n + 1:] if value is not None), None)

    windows = []
    for n, packet in enumerate(result.packets):
        later = [cycle for cycle in acquisitions if cycle > decisions[n]]
        for address, value in tt.decision_words(packet).items():
            windows.append((n, address, value, decisions[n], later[0] if later else None))
        if not packet.decision.ok or packet.estimate is None or not packet.windows:
            continue
        words = tt.packet_words(packet)
        last = packet.windows[-1]
        ready = last.issue + rx.WINDOW_LATENCY + rx.fft.LATENCY + rx.fft.LANE_N + rx.SYMBOL_READY_LATENCY
        windows.append((n, REGS.REG_RES_EXP, words[REGS.REG_RES_EXP], ready, following(outputs, n)))
        windows.append((n, REGS.REG_RES_SLIPS, words[REGS.REG_RES_SLIPS], last.issue,
                        decisions[n + 1] if n + 1 < len(decisions) else None))
        for address in (REGS.REG_RES_RESIDUAL, REGS.REG_RES_SMOOTH):
            windows.append((n, address, words[address], corrections[n], following(corrections, n)))
    return windows


def plan_reads(sequence, rng):
    """Read every result register of every packet at a random cycle where the model holds its value."""
    events = []
    skipped = []
    for n, address, value, low, high in register_windows(sequence.result):
        read = tt.Read(cycle=None, packet=n, words={address: value})
        label = f"{tt.NAMES[address]} of packet {n}"
        if high is None:
            events.append(Event(cycle=None, kind="read", read=read, label=label))
            continue
        low += READ_MARGIN
        high -= READ_MARGIN
        if high - low < 2 * ACCESS_CYCLES:
            skipped.append(label)
            continue
        read.cycle = int(rng.integers(low, high - ACCESS_CYCLES + 1))
        events.append(Event(cycle=read.cycle, kind="read", read=read, latest=high - ACCESS_CYCLES, earliest=low,
                            label=label))
    return events, skipped


def staged_cost(words, staged):
    return ACCESS_CYCLES * sum(1 for address, value in words.items() if staged.get(address) != value)


def plan_commits(sequence, rng):
    """Place the commit of every later set, with refused and superseded commits beside some of them."""
    events = []
    staged = setting_words(sequence.configs[0])
    ready_at = 0
    result = sequence.result

    # Commits meet detections only where the model acquires exactly the packets sent
    aligned = len(result.packets) == len(sequence.configs) and all(p.decision.ok for p in result.packets)
    meets = sequence.meets if aligned and sequence.meets else [None] * len(sequence.configs)

    def detection(k):
        return rx.smp_cycle(result.packets[k].trigger) + FREEZE_LATENCY

    # Place a commit in an exact cycle if its set can be staged before it
    def exact(cycle, config, words, label):
        nonlocal staged, ready_at
        if ready_at + staged_cost(words, staged) + COMMIT_CYCLES + READ_MARGIN > cycle:
            return False
        events.append(Event(cycle=cycle, kind="exact", config=config, words=words, label=label))
        staged = words
        ready_at = cycle
        return True

    for n, (low, high) in enumerate(commit_windows(sequence)):
        # Packet n kept the set before it, so the next set is committed in the cycle of its detection
        if meets[n] == 0:
            config = sequence.configs[n + 1] if n + 1 < len(sequence.configs) else sequence.spare
            words = setting_words(config)
            if not exact(detection(n), config, words, f"set {n + 1} in the cycle of detection {n}"):
                return None, f"no room to stage the set committed in the cycle of detection {n}"
            continue
        if n + 1 >= len(sequence.configs):
            break
        config = sequence.configs[n + 1]
        words = setting_words(config)
        if meets[n + 1] == 0:
            continue

        # Commit the set of packet n + 1 one cycle ahead of its detection, unless the mask changes and
        # must be in force from the re-arm
        if meets[n + 1] == -1 and config.ant_mask == sequence.configs[n].ant_mask:
            if not exact(detection(n + 1) - 1, config, words, f"set {n + 1} one cycle ahead of detection {n + 1}"):
                return None, f"no room to stage set {n + 1} ahead of its detection"
            continue
        opening = low
        low = max(opening, ready_at + staged_cost(words, staged) + COMMIT_CYCLES)
        if low > high:
            return None, f"no room to stage set {n + 1} between cycles {ready_at} and {high}"

        # Commit a different valid set first, which the later commit replaces
        if rng.random() < 0.25:
            decoy = draw_settings(rng, config.detect, config.num_data + 1, config)
            decoy.chest.smooth_taps = config.chest.smooth_taps
            decoy_words = setting_words(decoy)
            first = max(opening, ready_at + staged_cost(decoy_words, staged) + COMMIT_CYCLES)
            last = high - staged_cost(words, decoy_words) - COMMIT_CYCLES
            if first <= last:
                cycle = int(rng.integers(first, last + 1))
                events.append(Event(cycle=cycle, kind="commit", config=decoy, words=decoy_words, latest=last,
                                    label=f"superseded set before set {n + 1}"))
                staged = decoy_words
                low = max(low, cycle + staged_cost(words, staged) + COMMIT_CYCLES)
        cycle = int(rng.integers(low, high + 1))
        events.append(Event(cycle=cycle, kind="commit", config=config, words=words, latest=high,
                            label=f"set {n + 1}"))
        staged = words
        ready_at = cycle

        # Refuse a broken set after the commit, which leaves the committed set in force
        if rng.random() < 0.3 and cycle + 3 * COMMIT_CYCLES < high:
            label, broken = refused_words(rng, staged)
            refuse = int(rng.integers(cycle + COMMIT_CYCLES, high - COMMIT_CYCLES + 1))
            events.append(Event(cycle=refuse, kind="refuse", words=broken, latest=high,
                                label=f"refused {label} after set {n + 1}"))
            staged = {**staged, **broken}
            ready_at = refuse
    return events, None


def clear_exact(commits, reads):
    """Move reads away from the cycles before a commit placed against a detection, or drop them."""
    kept = []
    dropped = []
    for event in reads:
        clash = next((c for c in commits if c.kind == "exact" and event.cycle is not None
                      and c.cycle - 4 * COMMIT_CYCLES <= event.cycle <= c.cycle + 2 * ACCESS_CYCLES), None)
        if clash is None:
            kept.append(event)
        elif clash.cycle + 3 * ACCESS_CYCLES <= event.latest:
            event.cycle = event.read.cycle = clash.cycle + 3 * ACCESS_CYCLES
            kept.append(event)
        elif clash.cycle - 5 * COMMIT_CYCLES >= event.earliest:
            event.cycle = event.read.cycle = clash.cycle - 5 * COMMIT_CYCLES
            kept.append(event)
        else:
            dropped.append(event.label)
    return kept, dropped


def plan(sequence, tables, rng):
    """Run the model and place every commit and read; the plan fails when a set cannot be staged in time."""
    expect(sequence, tables)
    commits, problem = plan_commits(sequence, rng)
    if commits is None:
        return problem
    reads, skipped = plan_reads(sequence, rng)
    reads, moved_off = clear_exact(commits, reads)
    skipped += moved_off
    timed = sorted([e for e in commits + reads if e.cycle is not None], key=lambda e: e.cycle)
    sequence.events = timed + [e for e in reads if e.cycle is None]
    sequence.skipped_reads = skipped
    return None
