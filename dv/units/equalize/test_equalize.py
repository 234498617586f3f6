"""Equalizer tests.

The harness plays a cycle stimulus and answers the bin store and channel read
ports from memories that this test fills. Every beat is checked against the
reference model, and the equalized points of the clean symbols against a
floating-point equalizer.
"""

import os
import random
from dataclasses import dataclass
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from ck_model import equalize

FFT_N = 512
USED_HALF = 200
NUM_ANT = int(os.environ.get("CK_EQ_NUM_ANT", "4"))
PASS_DELAY = 80
CH_RD_LATENCY = int(os.environ.get("CK_EQ_CH_RD_LATENCY", "2"))
LANE_LATENCY = 25
PERIOD = 288
SEED = 20261220
KIND_LS1, KIND_LS2, KIND_DATA = 0, 1, 2
EVM_LIMIT_DB = -20.0
EVM_LOSS_LIMIT_DB = 0.05


def log(message):
    print(f"equalize: {message}", flush=True)


@dataclass
class Symbol:
    cycle: int
    slot: int
    pkt: int
    index: int
    last: int = 0
    kind: int = KIND_DATA
    block_exp: int = 0
    symbol_id: int = 0
    channel_id: int = 0
    trk: tuple = None
    trk_cycle: int = None
    trk_match: bool = True
    clean: bool = True
    snr_db: float = None


def tag_bits(pkt, kind, index, last, slip=0, nco_ver=0):
    return (pkt << 18) | (kind << 16) | (index << 6) | (last << 5) | (slip << 4) | nco_ver


def pack_pair(values):
    word = 0
    for lane, (re, im) in enumerate(values):
        word |= ((re & 0xFFFF) | ((im & 0xFFFF) << 16)) << (32 * lane)
    return word


def random_pilots(rng):
    candidates = [k for k in range(-USED_HALF, USED_HALF + 1) if k != 0]
    return sorted(rng.sample(candidates, 16))


def make_channel(rng, scale):
    """Frequency response of a few random taps per antenna, at FFT bins."""
    taps = [
        np.array([complex(rng.gauss(0, 1), rng.gauss(0, 1)) * 0.7 ** t for t in range(6)])
        for _ in range(NUM_ANT)
    ]
    return np.array([np.fft.fft(tap, FFT_N) for tap in taps]) * scale


def pilot_mask(pilots):
    mask = np.zeros(FFT_N, bool)
    mask[[k % FFT_N for k in pilots]] = True
    return mask


def float_equalize(y, h, ant_mask, phase_turns, slope_turns):
    """Floating-point maximum-ratio combining and de-rotation, per FFT bin."""
    y = np.asarray(y, dtype=float)
    h = np.asarray(h, dtype=float)
    yc = y[..., 0] + 1j * y[..., 1]
    hc = h[..., 0] + 1j * h[..., 1]
    mask = np.array([(ant_mask >> a) & 1 for a in range(y.shape[0])], dtype=float)[:, None]
    num = np.sum(mask * yc * np.conj(hc), axis=0)
    den = np.sum(mask * np.abs(hc) ** 2, axis=0)
    k = np.arange(FFT_N)
    k = np.where(k < FFT_N // 2, k, k - FFT_N)
    with np.errstate(divide="ignore", invalid="ignore"):
        x = np.where(den > 0, num / den, 0)
    return x * np.exp(-2j * np.pi * (phase_turns + slope_turns * k))


def to_int_pairs(values, width=16):
    limit = (1 << (width - 1)) - 1
    re = np.clip(np.round(values.real), -limit - 1, limit).astype(np.int64)
    im = np.clip(np.round(values.imag), -limit - 1, limit).astype(np.int64)
    return np.stack([re, im], axis=-1)


class Scenario:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.pilots = random_pilots(self.rng)
        self.symbols = []
        self.symbol_data = {}
        self.points = {}
        self.channel_true = {}
        self.channels = {}
        self.contexts = [(0xF, 64, 32), (0x5, 45, 200)]
        self.resets = []

    def add_channel(self, channel_id, scale):
        true = make_channel(self.rng, scale)
        self.channel_true[channel_id] = true
        self.channels[channel_id] = to_int_pairs(true)

    def add_data(self, symbol_id, channel_id, order, rotate, amplitude, noise, snr_db=None):
        """Points of one symbol on every bin, passed through the true channel,
        turned by the tracker phase, with complex Gaussian noise of a given
        deviation or at a given per-antenna SNR."""
        if order == 4:
            levels = np.array([-1, 1])
        else:
            levels = np.array([-3, -1, 1, 3])
        points = self.np_rng.choice(levels, (FFT_N,)) + 1j * self.np_rng.choice(levels, (FFT_N,))
        points = points / np.sqrt(np.mean(np.abs(points) ** 2))
        k = np.arange(FFT_N)
        k = np.where(k < FFT_N // 2, k, k - FFT_N)
        phase, slope = rotate
        turn = np.exp(2j * np.pi * (phase / 65536 + slope / 2**24 * k))
        true = self.channel_true[channel_id] * np.sqrt(2)
        received = true * points * amplitude * turn
        if snr_db is not None:
            noise = np.sqrt(np.mean(np.abs(received) ** 2) / 10 ** (snr_db / 10) / 2)
        received += (self.np_rng.normal(size=received.shape) + 1j * self.np_rng.normal(size=received.shape)) * noise
        self.symbol_data[symbol_id] = to_int_pairs(received)
        self.points[symbol_id] = points

    def stimulus(self, length):
        words = [1] * length
        for begin, end in self.resets:
            for cycle in range(begin, end):
                words[cycle] = 0
        channel_now = 0
        events = sorted(self.symbols, key=lambda s: s.cycle)
        for cycle in range(length):
            for symbol in events:
                if symbol.cycle == cycle:
                    channel_now = symbol.channel_id
            words[cycle] |= channel_now << 11
        for symbol in self.symbols:
            word = 1 << 1
            word |= symbol.slot << 2
            word |= symbol.block_exp << 3
            word |= symbol.symbol_id << 7
            word |= tag_bits(symbol.pkt, symbol.kind, symbol.index, symbol.last, 0, 1) << 16
            words[symbol.cycle] |= word
            if symbol.trk is not None:
                phase, slope, tag = symbol.trk
                word = 1 << 40
                word |= tag << 41
                word |= phase << 64
                word |= (slope & 0xFFFF) << 80
                words[symbol.trk_cycle] |= word
        return words


def write_bins(path, tables, count):
    """Write count tables of bins as pairs per antenna, zeros for a table the scenario lacks."""
    with open(path, "w") as out:
        for table_id in range(count):
            data = tables.get(table_id, np.zeros((NUM_ANT, FFT_N, 2), dtype=np.int64))
            for pair in range(FFT_N // 2):
                for a in range(NUM_ANT):
                    values = [tuple(int(v) for v in data[a][2 * pair + lane]) for lane in range(2)]
                    out.write(f"{pack_pair(values):016x}\n")


def write_files(directory, scenario, length):
    directory.mkdir(parents=True, exist_ok=True)
    with open(directory / "stim.hex", "w") as out:
        for word in scenario.stimulus(length):
            out.write(f"{word:032x}\n")
    write_bins(directory / "symbols.hex", scenario.symbol_data, 16)
    write_bins(directory / "channels.hex", scenario.channels, 4)
    with open(directory / "ctx.hex", "w") as out:
        for ant_mask, out_scale, weight_scale in scenario.contexts:
            out.write(f"{(ant_mask << 16) | (out_scale << 8) | weight_scale:08x}\n")
    mask = 0
    for k in scenario.pilots:
        mask |= 1 << (k % FFT_N)
    with open(directory / "mask.hex", "w") as out:
        out.write(f"{mask:0128x}\n")


def parse_output(path):
    beats, reads = [], []
    with open(path) as text:
        for line in text:
            fields = line.split()
            if not fields:
                continue
            values = [int(v) for v in fields[1:]]
            if fields[0] == "B":
                beats.append(values)
            elif fields[0] == "R":
                reads.append(values)
            else:
                raise AssertionError(f"unparsed output line: {line!r}")
    return beats, reads


def expected_symbol(scenario, symbol):
    ant_mask, out_scale, weight_scale = scenario.contexts[symbol.pkt]
    phase, slope = 0, 0
    if symbol.trk is not None and symbol.trk_match:
        phase, slope = symbol.trk[0], symbol.trk[1]
    y = scenario.symbol_data[symbol.symbol_id]
    h = scenario.channels[symbol.channel_id]
    settings = equalize.EqualizeSettings(out_scale=out_scale, weight_scale=weight_scale, ant_mask=ant_mask)
    result = equalize.equalize(
        y[..., 0], y[..., 1], h[..., 0], h[..., 1], pilot_mask(scenario.pilots), settings, phase, slope,
        symbol.block_exp,
    )
    return list(zip(result.i.tolist(), result.q.tolist(), result.weight.tolist()))


def check_reads(reads, data_symbols, failures):
    by_cycle = {r[0]: r for r in reads}
    expected_cycles = set()
    for symbol in data_symbols:
        for count in range(equalize.PASS_PAIRS):
            cycle = symbol.cycle + PASS_DELAY + count
            expected_cycles.add(cycle)
            pair = (equalize.FIRST_PAIR + count) % 256
            read = by_cycle.get(cycle)
            want = [cycle, 1, symbol.slot, pair, 1, pair]
            if read != want:
                failures.append(f"read at cycle {cycle}: got {read}, want {want}")
                break
    extra = sorted(set(by_cycle) - expected_cycles)
    if extra:
        failures.append(f"{len(extra)} unexpected read cycles, first {extra[0]}")


def check_beats(scenario, beats, data_symbols, failures):
    position = 0
    for number, symbol in enumerate(data_symbols):
        want = expected_symbol(scenario, symbol)
        got = beats[position : position + equalize.BEATS]
        position += equalize.BEATS
        where = f"symbol {number} (pkt {symbol.pkt} index {symbol.index})"
        if len(got) != equalize.BEATS:
            failures.append(f"{where}: {len(got)} beats, want 192")
            return
        first_allowed = symbol.cycle + PASS_DELAY + CH_RD_LATENCY + LANE_LATENCY + 1
        last_allowed = first_allowed + equalize.PASS_PAIRS - 1
        mismatches = 0
        for b, beat in enumerate(got):
            cycle, pkt, last, pkt_first, pkt_last, early_end = beat[:6]
            lanes = [tuple(beat[6:9]), tuple(beat[9:12])]
            flags = (pkt, last, pkt_first, pkt_last, early_end)
            want_flags = (
                symbol.pkt,
                int(b == 191),
                int(b == 0 and symbol.index == 0),
                int(b == 191 and symbol.last == 1),
                0,
            )
            if flags != want_flags:
                failures.append(f"{where} beat {b}: flags {flags}, want {want_flags}")
            if not first_allowed <= cycle <= last_allowed:
                failures.append(f"{where} beat {b}: cycle {cycle} outside [{first_allowed}, {last_allowed}]")
            for lane in range(2):
                if lanes[lane] != want[2 * b + lane]:
                    mismatches += 1
                    if mismatches <= 4:
                        failures.append(
                            f"{where} beat {b} lane {lane}: got {lanes[lane]}, want {want[2 * b + lane]}"
                        )
        log(f"{where}: 192 beats, {mismatches} lane mismatches")
    if position != len(beats):
        failures.append(f"{len(beats) - position} beats after the last expected symbol")


def check_evm(scenario, beats, data_symbols, failures):
    """Compare the clean symbols with the transmitted points through a
    floating-point equalizer of the same integer inputs."""
    position = 0
    data_bins = equalize.data_bins(pilot_mask(scenario.pilots))
    for number, symbol in enumerate(data_symbols):
        got = beats[position : position + equalize.BEATS]
        position += equalize.BEATS
        if not symbol.clean:
            continue
        ant_mask, out_scale, _ = scenario.contexts[symbol.pkt]
        phase, slope = symbol.trk[0], symbol.trk[1]
        lanes = []
        for beat in got:
            lanes.append(complex(beat[6], beat[7]))
            lanes.append(complex(beat[9], beat[10]))
        rtl = np.array(lanes) / (out_scale * 2**7)
        reference = float_equalize(
            scenario.symbol_data[symbol.symbol_id],
            scenario.channels[symbol.channel_id],
            ant_mask,
            phase / 65536,
            slope / 2**24,
        )
        bins = np.array([k % FFT_N for k in data_bins])
        points = scenario.points[symbol.symbol_id][bins]
        gain = np.vdot(points, reference[bins]) / np.vdot(points, points)
        error_fixed = np.mean(np.abs(rtl - reference[bins]) ** 2) / np.mean(np.abs(reference[bins]) ** 2)
        error_points = np.mean(np.abs(rtl / gain - points) ** 2) / np.mean(np.abs(points) ** 2)
        error_float = np.mean(np.abs(reference[bins] / gain - points) ** 2) / np.mean(np.abs(points) ** 2)
        fixed_db = 10 * np.log10(max(error_fixed, 1e-30))
        evm_db = 10 * np.log10(max(error_points, 1e-30))
        float_db = 10 * np.log10(max(error_float, 1e-30))
        log(f"symbol {number}: fixed-point error {fixed_db:.1f} dB, EVM {evm_db:.2f} dB, floating EVM {float_db:.2f} dB")
        if symbol.snr_db is not None and evm_db - float_db > EVM_LOSS_LIMIT_DB:
            failures.append(f"symbol {number}: EVM {evm_db - float_db:.3f} dB above the floating equalizer")
        if fixed_db > -60.0:
            failures.append(f"symbol {number}: fixed-point error {fixed_db:.1f} dB above -60 dB")
        if evm_db > EVM_LIMIT_DB:
            failures.append(f"symbol {number}: EVM {evm_db:.1f} dB above {EVM_LIMIT_DB} dB")


async def run_scenario(dut, scenario, length, name):
    directory = Path(os.environ["CK_BUILD_DIR"])
    write_files(directory, scenario, length)
    log(f"{name}: {NUM_ANT} antennas, channel latency {CH_RD_LATENCY}, {length} cycles, "
        f"{len(scenario.symbols)} symbol events")
    dut.num_cycles.value = length
    dut.start.value = 1
    await RisingEdge(dut.done)
    dut.start.value = 0
    await FallingEdge(dut.done)
    return parse_output(directory / "out.txt")


async def setup(dut):
    dut.start.value = 0
    dut.num_cycles.value = 0
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await RisingEdge(dut.clk)


@cocotb.test()
async def packets_bit_exact(dut):
    """Two packets with QPSK and 16-QAM, tracker results on and off, an
    ignored long symbol, a masked antenna set and a late tracker result."""
    await setup(dut)
    scenario = Scenario(SEED)
    scenario.add_channel(0, 1800)
    scenario.add_channel(1, 900)
    symbols = scenario.symbols
    base = 40
    rotations = [(0, 0), (12000, 300), (65000, -2000), (30000, 9000), (5000, -150), (40000, 64)]
    orders = [4, 4, 16, 16, 4, 16]

    # Long symbols before the data are ignored
    symbols.append(Symbol(base, 0, 0, 0, kind=KIND_LS1, symbol_id=15))
    symbols.append(Symbol(base + PERIOD, 1, 0, 0, kind=KIND_LS2, symbol_id=15))
    for index in range(4):
        cycle = base + (2 + index) * PERIOD
        symbol = Symbol(cycle, index % 2, 0, index, last=int(index == 3), block_exp=3, symbol_id=index)
        symbol.trk = (*rotations[index], tag_bits(0, KIND_DATA, index, int(index == 3)))
        symbol.trk_cycle = cycle + 20
        symbols.append(symbol)
    symbols[-1].trk_cycle = symbols[-1].cycle + PASS_DELAY - 1
    symbols[-2].snr_db = 30.0
    symbols[-1].snr_db = 30.0

    # Second packet, antennas 0 and 2 only, other scales
    for index in range(2):
        cycle = base + (7 + index) * PERIOD
        symbol = Symbol(
            cycle, (index + 1) % 2, 1, index, last=int(index == 1), block_exp=5, symbol_id=4 + index, channel_id=1
        )
        symbol.trk = (*rotations[4 + index], tag_bits(1, KIND_DATA, index, int(index == 1)))
        symbol.trk_cycle = cycle + 60
        symbols.append(symbol)

    # A tracker result for another symbol is not applied
    stale = Symbol(base + 10 * PERIOD, 0, 1, 7, block_exp=5, symbol_id=6, channel_id=1, clean=False)
    stale.trk = (20000, 500, tag_bits(1, KIND_DATA, 6, 0))
    stale.trk_cycle = stale.cycle + 30
    stale.trk_match = False
    symbols.append(stale)

    for symbol in symbols:
        if symbol.kind != KIND_DATA:
            continue
        rotate = (symbol.trk[0], symbol.trk[1]) if symbol.trk_match else (0, 0)
        order = orders[min(symbol.symbol_id, len(orders) - 1)]
        scenario.add_data(symbol.symbol_id, symbol.channel_id, order, rotate, 0.5, 2.0, symbol.snr_db)

    length = base + 12 * PERIOD
    beats, reads = await run_scenario(dut, scenario, length, "two packets")
    data_symbols = sorted((s for s in symbols if s.kind == KIND_DATA), key=lambda s: s.cycle)
    failures = []
    check_reads(reads, data_symbols, failures)
    check_beats(scenario, beats, data_symbols, failures)
    check_evm(scenario, beats, data_symbols, failures)
    for line in failures[:20]:
        log(f"FAIL {line}")
    assert not failures, f"{len(failures)} failures"


@cocotb.test()
async def limits_bit_exact(dut):
    """Zero channel, saturating outputs and weights, tiny channel words and
    an all-antennas-off context."""
    await setup(dut)
    scenario = Scenario(SEED + 1)
    scenario.contexts = [(0xF, 255, 255), (0x0, 64, 64)]
    scenario.add_channel(0, 2000)
    channel = scenario.channels[0].copy()
    rng = scenario.rng
    for n in rng.sample(range(FFT_N), 60):
        channel[:, n, :] = 0
    for n in rng.sample(range(FFT_N), 60):
        channel[:, n, :] = np.array([[rng.randint(-3, 3), rng.randint(-3, 3)] for _ in range(NUM_ANT)])
    for n in rng.sample(range(FFT_N), 20):
        channel[:, n, :] = -32768
    scenario.channels[0] = channel
    scenario.channel_true[0] = channel[..., 0] + 1j * channel[..., 1]
    full = np.array(
        [[[rng.randint(-32768, 32767), rng.randint(-32768, 32767)] for _ in range(FFT_N)] for _ in range(NUM_ANT)]
    )
    scenario.symbol_data[0] = full
    scenario.symbol_data[1] = full // 64
    scenario.points[0] = scenario.points[1] = np.zeros(FFT_N)
    base = 20
    for number, (pkt, exp) in enumerate([(0, 0), (0, 9), (1, 2)]):
        symbol = Symbol(base + number * PERIOD, number % 2, pkt, number, block_exp=exp, symbol_id=min(number, 1))
        symbol.trk = (rng.randint(0, 65535), rng.randint(-32768, 32767), tag_bits(pkt, KIND_DATA, number, 0))
        symbol.trk_cycle = symbol.cycle + 5
        symbol.clean = False
        scenario.symbols.append(symbol)
    length = base + 4 * PERIOD
    beats, reads = await run_scenario(dut, scenario, length, "limits")
    failures = []
    check_reads(reads, scenario.symbols, failures)
    check_beats(scenario, beats, scenario.symbols, failures)
    saturated = sum(1 for beat in beats for v in (beat[6], beat[7], beat[9], beat[10]) if abs(v) >= 32767)
    full_weight = sum(1 for beat in beats for v in (beat[8], beat[11]) if v == 255)
    log(f"limits: {saturated} saturated parts, {full_weight} full weights")
    if saturated == 0 or full_weight == 0:
        failures.append("the limits scenario reached no saturation")
    for line in failures[:20]:
        log(f"FAIL {line}")
    assert not failures, f"{len(failures)} failures"


@cocotb.test()
async def reset_mid_pass(dut):
    """A reset during a pass ends it, and the next packet comes out whole,
    including a symbol that arrives in the first cycle after reset."""
    await setup(dut)
    scenario = Scenario(SEED + 2)
    scenario.add_channel(0, 1500)
    base = 20
    first = Symbol(base, 0, 0, 0, symbol_id=0)
    first.trk = (100, 10, tag_bits(0, KIND_DATA, 0, 0))
    first.trk_cycle = base + 3
    reset_begin = base + PASS_DELAY + 120
    reset_end = reset_begin + 5
    scenario.resets.append((reset_begin, reset_end))
    second = Symbol(reset_end, 1, 1, 0, last=0, symbol_id=1)
    second.trk = (7000, -40, tag_bits(1, KIND_DATA, 0, 0))
    second.trk_cycle = reset_end + 10
    third = Symbol(reset_end + PERIOD, 0, 1, 1, last=1, symbol_id=2)
    third.trk = (7100, -42, tag_bits(1, KIND_DATA, 1, 1))
    third.trk_cycle = third.cycle + 50
    scenario.symbols += [first, second, third]
    for symbol in scenario.symbols:
        scenario.add_data(symbol.symbol_id, 0, 16, symbol.trk[:2], 0.5, 2.0)
    length = reset_end + 3 * PERIOD
    beats, reads = await run_scenario(dut, scenario, length, "reset")
    failures = []
    before = [b for b in beats if b[0] <= reset_begin]
    after = [b for b in beats if b[0] > reset_begin]
    log(f"reset: {len(before)} beats before the reset, {len(after)} after")
    if not 0 < len(before) < equalize.BEATS:
        failures.append(f"{len(before)} beats before the reset, want a partial symbol")
    check_reads([r for r in reads if r[0] >= reset_end], [second, third], failures)
    check_beats(scenario, after, [second, third], failures)
    check_evm(scenario, after, [second, third], failures)
    for line in failures[:20]:
        log(f"FAIL {line}")
    assert not failures, f"{len(failures)} failures"
