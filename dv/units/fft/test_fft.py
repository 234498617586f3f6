"""FFT unit tests against NumPy and the reference model."""

from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge, Timer

from ck_model import fft as model

LATENCY = model.LATENCY
PAIRS = model.LANE_N
IN_W = 12
SAMPLE_MAX = (1 << (IN_W - 1)) - 1
SAMPLE_MIN = -(1 << (IN_W - 1))
TAG_W = 19
PKT_BIT = TAG_W - 1
SHIFT_W = 9
SAMPLE_MASK = (1 << IN_W) - 1
LEAD_CYCLES = 5
DRAIN_CYCLES = LATENCY + PAIRS + 40
BOUND_SLACK = 1.001
DEFAULT_SCHEDULE = model.DEFAULT_SCHEDULE
USED_BINS = np.r_[1:201, 312:512]


@dataclass
class Window:
    samples: np.ndarray
    tag: int
    schedule: int
    first_cycle: int = 0
    label: str = ""
    expected: list = field(default_factory=list)


def ofdm_symbol(rng, level_dbfs=-12.0):
    """QPSK on the 400 used bins, scaled to the given RMS and rounded to 12 bits."""
    spectrum = np.zeros(model.FFT_N, dtype=complex)
    spectrum[USED_BINS] = rng.choice([-1.0, 1.0], USED_BINS.size) + 1j * rng.choice([-1.0, 1.0], USED_BINS.size)
    time = np.fft.ifft(spectrum)
    time *= (1 << (IN_W - 1)) * 10 ** (level_dbfs / 20) / np.sqrt(np.mean(np.abs(time) ** 2))
    return quantize(time)


def quantize(values):
    re = np.clip(np.floor(values.real + 0.5), SAMPLE_MIN, SAMPLE_MAX)
    im = np.clip(np.floor(values.imag + 0.5), SAMPLE_MIN, SAMPLE_MAX)
    return re + 1j * im


def tone(bin_index, amplitude):
    n = np.arange(model.FFT_N)
    return quantize(amplitude * np.exp(2j * np.pi * bin_index * n / model.FFT_N))


def random_tag(rng, pkt):
    return (pkt << PKT_BIT) | int(rng.integers(0, 1 << PKT_BIT))


def pack_stimulus(valid, first, tag, shift1, shift0, pair, reset=0):
    word = (((reset << 1) | valid) << 1) | first
    word = (word << TAG_W) | tag
    word = (word << SHIFT_W) | shift1
    word = (word << SHIFT_W) | shift0
    data = 0
    for element in (1, 0):
        sample = pair[element]
        data = (data << IN_W) | (int(sample.imag) & SAMPLE_MASK)
        data = (data << IN_W) | (int(sample.real) & SAMPLE_MASK)
    return (word << (4 * IN_W)) | data


def build_stimulus(windows, gaps, slot_schedules, rng, scramble=False):
    """Place windows with the given gaps and return the stimulus words."""
    words = []
    idle = pack_stimulus(0, 0, 0, slot_schedules[1], slot_schedules[0], (0j, 0j))
    words += [idle] * LEAD_CYCLES
    for number, window in enumerate(windows):
        if number > 0:
            words += [idle] * gaps[number - 1]
        window.first_cycle = len(words)
        for m in range(PAIRS):
            shifts = slot_schedules
            if scramble and m > 0:
                shifts = [int(value) for value in rng.integers(0, 1 << SHIFT_W, 2)]
            pair = (window.samples[2 * m], window.samples[2 * m + 1])
            words.append(pack_stimulus(1, int(m == 0), window.tag, shifts[1], shifts[0], pair))
    words += [idle] * DRAIN_CYCLES
    return words


@dataclass
class Record:
    cycle: int
    first: int
    last: int
    k: int
    ovf: int
    data: int
    tag: int
    exp: int


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def unpack_bins(data):
    bins = []
    for element in range(2):
        word = (data >> (32 * element)) & 0xFFFFFFFF
        bins.append(signed(word & 0xFFFF, 16) + 1j * signed(word >> 16, 16))
    return bins


async def run(dut, words):
    """Let the SystemVerilog driver play the stimulus and return its output records."""
    directory = Path(cocotb.plusargs["CK_FFT_DIR"])
    directory.mkdir(parents=True, exist_ok=True)
    (directory / "stimulus.hex").write_text("".join(f"{word:x}\n" for word in words))
    dut.num_cycles.value = len(words)
    dut.start.value = 0
    await Timer(1, unit="ns")
    dut.start.value = 1
    await RisingEdge(dut.done)
    dut.start.value = 0
    records = []
    for line in (directory / "outputs.txt").read_text().split("\n"):
        if not line.strip():
            continue
        fields = line.split()
        assert len(fields) == 8, f"unparsed output line: {line!r}"
        records.append(
            Record(
                cycle=int(fields[0]),
                first=int(fields[1]),
                last=int(fields[2]),
                k=int(fields[3]),
                ovf=int(fields[4]),
                data=int(fields[5], 16),
                tag=int(fields[6], 16),
                exp=int(fields[7]),
            )
        )
    return records


def model_symbol(window):
    """Output pairs (k, bin k, bin k + 256) of one window in output order, exponent and flag."""
    result = model.fft(window.samples.real, window.samples.imag, window.schedule)
    k, low, high = model.output_stream(result)
    pairs = [(int(k[j]), low[j], high[j]) for j in range(PAIRS)]
    return pairs, result.exponent, bool(result.overflow[0])


def check_windows(dut, windows, records):
    """Compare every symbol with the model bit for bit and with NumPy within the bound."""
    assert len(records) == PAIRS * len(windows), (
        f"expected {PAIRS * len(windows)} output pairs, got {len(records)}"
    )
    bit_reversed = [int(k) for k in model.bitrev(np.arange(PAIRS), 8)]
    summary = []
    for number, window in enumerate(windows):
        symbol = records[PAIRS * number : PAIRS * (number + 1)]
        name = f"{window.label} window {number}"
        start = window.first_cycle + LATENCY
        assert symbol[0].cycle == start, f"{name}: first output in cycle {symbol[0].cycle}, expected {start}"
        for j, record in enumerate(symbol):
            assert record.cycle == start + j, f"{name}: output {j} in cycle {record.cycle}"
            assert record.first == int(j == 0), f"{name}: fft_first wrong at output {j}"
            assert record.last == int(j == PAIRS - 1), f"{name}: fft_last wrong at output {j}"
            assert record.k == bit_reversed[j], f"{name}: fft_k {record.k} at output {j}"
            assert record.tag == window.tag, f"{name}: tag {record.tag:x}, expected {window.tag:x}"

        pairs, exponent, overflow = model_symbol(window)
        assert symbol[0].exp == exponent, f"{name}: fft_exp {symbol[0].exp}, expected {exponent}"
        assert symbol[-1].ovf == int(overflow), f"{name}: fft_ovf {symbol[-1].ovf}, model {overflow}"

        mismatches = 0
        output = np.zeros(model.FFT_N, dtype=complex)
        for j, record in enumerate(symbol):
            low, high = unpack_bins(record.data)
            k, model_low, model_high = pairs[j]
            output[k] = low
            output[k + PAIRS] = high
            if low != model_low or high != model_high:
                if mismatches < 5:
                    dut._log.error(
                        f"{name}: pair k={k} RTL {low} {high}, model {model_low} {model_high}"
                    )
                mismatches += 1
        assert mismatches == 0, f"{name}: {mismatches} pairs differ from the model"

        reference = np.fft.fft(window.samples) * 2.0 ** (4 - exponent)
        error = np.abs(output - reference)
        bound = model.error_bound(window.schedule) * BOUND_SLACK
        if not overflow:
            assert error.max() <= bound, f"{name}: error {error.max():.2f} LSB above bound {bound:.2f}"
        signal = np.mean(np.abs(reference) ** 2)
        noise = np.mean(error**2)
        ratio = 10 * np.log10(signal / noise) if noise > 0 else float("inf")
        dut._log.info(
            f"{name}: schedule {window.schedule:#05x} exp {exponent} ovf {int(overflow)} "
            f"max error {error.max():.2f} LSB (bound {bound:.2f}) SNR {ratio:.1f} dB"
        )
        window.expected = output
        summary.append((error.max(), bound, overflow))
    return summary


@cocotb.test()
async def test_noise_default(dut):
    """Back-to-back OFDM symbols at -12 dBFS with the default schedule."""
    rng = np.random.default_rng(101)
    windows = [
        Window(ofdm_symbol(rng), random_tag(rng, 0), DEFAULT_SCHEDULE, label="noise") for _ in range(6)
    ]
    words = build_stimulus(windows, [0] * 5, [DEFAULT_SCHEDULE, 0x000], rng)
    dut._log.info(f"noise: {len(windows)} windows, {len(words)} cycles")
    records = await run(dut, words)
    summary = check_windows(dut, windows, records)
    assert not any(overflow for _, _, overflow in summary), "default schedule overflowed on -12 dBFS symbols"


@cocotb.test()
async def test_full_scale(dut):
    """Full-scale inputs saturate, set the flag and never wrap."""
    rng = np.random.default_rng(202)
    loud = quantize(rng.choice([SAMPLE_MIN, SAMPLE_MAX], model.FFT_N) + 1j * rng.choice([SAMPLE_MIN, SAMPLE_MAX], model.FFT_N))
    positive = np.full(model.FFT_N, SAMPLE_MAX + 1j * SAMPLE_MAX)
    negative = np.full(model.FFT_N, SAMPLE_MIN + 1j * SAMPLE_MIN)
    windows = [
        Window(loud, random_tag(rng, 0), 0x000, label="full-scale noise, no shift"),
        Window(positive, random_tag(rng, 0), 0x000, label="positive full-scale DC"),
        Window(negative, random_tag(rng, 0), 0x000, label="negative full-scale DC"),
        Window(loud, random_tag(rng, 1), 0x1FF, label="full-scale noise, all shifts"),
    ]
    words = build_stimulus(windows, [0, 16, 0], [0x000, 0x1FF], rng)
    records = await run(dut, words)
    summary = check_windows(dut, windows, records)
    for number in range(3):
        assert summary[number][2], f"window {number}: saturation did not set the overflow flag"
    top = (1 << 15) - 1
    for window, value in ((windows[1], top + 1j * top), (windows[2], -(top + 1) - 1j * (top + 1))):
        assert window.expected[0] == value, f"{window.label}: bin 0 is {window.expected[0]}, expected {value}"
        assert np.all(window.expected[1:] == 0), f"{window.label}: bins other than 0 are not zero"


@cocotb.test()
async def test_tones(dut):
    """Single tones land in their bin within the error bound."""
    rng = np.random.default_rng(303)
    bins = [0, 1, 37, 200, 256, 311, 511]
    windows = [
        Window(tone(index, 100.0), random_tag(rng, 0), DEFAULT_SCHEDULE, label=f"tone {index}") for index in bins
    ]
    words = build_stimulus(windows, [0] * (len(windows) - 1), [DEFAULT_SCHEDULE, 0x000], rng)
    records = await run(dut, words)
    check_windows(dut, windows, records)
    for index, window in zip(bins, windows):
        peak = int(np.argmax(np.abs(window.expected)))
        assert peak == index, f"tone {index}: peak in bin {peak}"


@cocotb.test()
async def test_gaps(dut):
    """Windows separated by 0, 32 and 64 idle cycles keep the fixed latency."""
    rng = np.random.default_rng(404)
    windows = [Window(ofdm_symbol(rng), random_tag(rng, 0), DEFAULT_SCHEDULE, label="gap") for _ in range(4)]
    words = build_stimulus(windows, [0, 32, 64], [DEFAULT_SCHEDULE, 0x000], rng)
    records = await run(dut, words)
    check_windows(dut, windows, records)


@cocotb.test()
async def test_schedules(dut):
    """Two schedules by packet slot, sampled only with in_first."""
    rng = np.random.default_rng(505)
    for slots in ([DEFAULT_SCHEDULE, 0x1FF], [0x01F, 0x0AB]):
        windows = []
        for number in range(4):
            pkt = number % 2
            windows.append(Window(ofdm_symbol(rng), random_tag(rng, pkt), slots[pkt], label=f"slot {pkt}"))
        words = build_stimulus(windows, [0, 7, 0], slots, rng, scramble=True)
        dut._log.info(f"schedules: slot 0 {slots[0]:#05x}, slot 1 {slots[1]:#05x}, context scrambled after in_first")
        records = await run(dut, words)
        check_windows(dut, windows, records)


@cocotb.test()
async def test_drain(dut):
    """The last window leaves completely with in_valid low afterwards."""
    rng = np.random.default_rng(606)
    idle = [pack_stimulus(0, 0, 0, 0, 0, (0j, 0j))] * (2 * DRAIN_CYCLES)
    records = await run(dut, idle)
    assert not records, f"{len(records)} output pairs without input"
    dut._log.info("drain: no output without input")
    window = Window(ofdm_symbol(rng), random_tag(rng, 1), DEFAULT_SCHEDULE, label="drain")
    words = build_stimulus([window], [], [0x000, DEFAULT_SCHEDULE], rng)
    records = await run(dut, words)
    check_windows(dut, [window], records)
    last_input = window.first_cycle + PAIRS - 1
    assert records[-1].cycle > last_input + LATENCY - 1, "symbol did not outlast its input"
    dut._log.info(f"drain: last input in cycle {last_input}, last output in cycle {records[-1].cycle}")


@cocotb.test()
async def test_overflow_sources(dut):
    """A saturated difference, the last output pair, or one part of a complex sum alone sets the flag."""
    rng = np.random.default_rng(707)
    step = np.where(np.arange(model.FFT_N) < model.FFT_N // 2, SAMPLE_MAX, SAMPLE_MIN) + 0j
    real_only = np.full(model.FFT_N, SAMPLE_MAX + 0j)
    imaginary_only = np.full(model.FFT_N, 1j * SAMPLE_MIN)
    windows = [
        Window(step, random_tag(rng, 0), 0x1FE, label="stage 0 difference"),
        Window(tone(511, 1800.0), random_tag(rng, 1), 0x0FF, label="final stage, last pair"),
        Window(real_only, random_tag(rng, 0), 0x1FE, label="real part alone"),
        Window(imaginary_only, random_tag(rng, 0), 0x1FE, label="imaginary part alone"),
        Window(ofdm_symbol(rng), random_tag(rng, 0), 0x1FE, label="clean symbol after saturation"),
    ]
    words = build_stimulus(windows, [0, 0, 0, 0], [0x1FE, 0x0FF], rng)
    records = await run(dut, words)
    summary = check_windows(dut, windows, records)
    for number, window in enumerate(windows[:4]):
        assert summary[number][2], f"{window.label}: the model shows no saturation"
    assert not summary[4][2], "the clean symbol saturates in the model"


@cocotb.test()
async def test_reset(dut):
    """A reset in mid-traffic cuts the symbols in flight, and a window in the first cycle after it is whole."""
    rng = np.random.default_rng(808)
    cut, lost, after = (
        Window(ofdm_symbol(rng), random_tag(rng, 0), DEFAULT_SCHEDULE, label="cut by reset"),
        Window(ofdm_symbol(rng), random_tag(rng, 0), DEFAULT_SCHEDULE, label="lost in reset"),
        Window(ofdm_symbol(rng), random_tag(rng, 1), DEFAULT_SCHEDULE, label="after reset"),
    )
    words = build_stimulus([cut, lost], [0], [DEFAULT_SCHEDULE, DEFAULT_SCHEDULE], rng)
    reset_start = cut.first_cycle + LATENCY + 100
    reset_cycles = 3
    words = words[:reset_start]
    hold = pack_stimulus(0, 0, lost.tag, DEFAULT_SCHEDULE, DEFAULT_SCHEDULE, (0j, 0j), reset=1)
    words += [hold] * reset_cycles
    after.first_cycle = len(words)
    for m in range(PAIRS):
        pair = (after.samples[2 * m], after.samples[2 * m + 1])
        words.append(pack_stimulus(1, int(m == 0), after.tag, DEFAULT_SCHEDULE, DEFAULT_SCHEDULE, pair))
    words += [pack_stimulus(0, 0, 0, DEFAULT_SCHEDULE, DEFAULT_SCHEDULE, (0j, 0j))] * DRAIN_CYCLES
    dut._log.info(f"reset: cycles {reset_start} to {reset_start + reset_cycles - 1}, next window in cycle {after.first_cycle}")
    records = await run(dut, words)

    before = [record for record in records if record.cycle < reset_start]
    rest = [record for record in records if record.cycle >= reset_start]
    expected = reset_start - (cut.first_cycle + LATENCY)
    assert len(before) == expected, f"{len(before)} pairs before the reset, expected {expected}"
    pairs, _, _ = model_symbol(cut)
    for j, record in enumerate(before):
        assert record.cycle == cut.first_cycle + LATENCY + j, f"cut symbol: output {j} in cycle {record.cycle}"
        low, high = unpack_bins(record.data)
        assert (record.k, low, high) == pairs[j], f"cut symbol: pair {j} differs from the model"
    dut._log.info(f"reset: {len(before)} pairs of the cut symbol matched before the reset")
    check_windows(dut, [after], rest)
