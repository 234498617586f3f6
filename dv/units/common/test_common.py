"""Shared block tests: multipliers, CORDIC, sine table and RAM wrappers."""

import math
import os
import random
from pathlib import Path

import cocotb

import gen_sine_rom
from unit_port import run_player

SEED = 20261220
ANGLE_W = 16
MUL_LATENCY = 2
CMUL_LATENCY = 3
CORDIC_EXTRA_LATENCY = 2
SINCOS_LATENCY = 4
RAM_LATENCY = 1

# CORDIC internals that the error bounds depend on
CORDIC_XY_GUARD = 4
CORDIC_Z_W = 22

MULS = [(16, 16, "random"), (12, 12, "random"), (7, 6, "exhaustive"), (18, 11, "random"), (2, 2, "exhaustive")]
CMULS = [(16, 16), (12, 17)]
CORDICS = [(16, 16), (24, 20)]
RAMS_1R1W = [(64, 32), (384, 80), (64, 128), (32, 140), (768, 48)]
RAMS_1P = [(100, 24), (512, 32), (128, 100), (512, 64), (256, 40)]


def work_dir():
    directory = cocotb.plusargs.get("ck_dir") or os.environ["CK_BUILD_DIR"]
    path = Path(directory)
    path.mkdir(parents=True, exist_ok=True)
    return path


def to_unsigned(value, width):
    return value & ((1 << width) - 1)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def write_words(name, words):
    path = work_dir() / f"{name}.in"
    path.write_text("".join(f"{word:x}\n" for word in words))


def read_results(name):
    """Return the recorded words; an unknown bit gives None for that cycle."""
    results = []
    for line in (work_dir() / f"{name}.out").read_text().split():
        try:
            results.append(int(line, 16))
        except ValueError:
            results.append(None)
    return results


def signed_range(width):
    return -(1 << (width - 1)), (1 << (width - 1)) - 1


def operand_values(rng, width, count):
    low, high = signed_range(width)
    corners = [low, low + 1, -1, 0, 1, high - 1, high]
    return [rng.choice(corners) if rng.random() < 0.1 else rng.randint(low, high) for _ in range(count)]


class Checker:
    """Count mismatches and keep the first few for the log."""

    def __init__(self, name):
        self.name = name
        self.checked = 0
        self.errors = []

    def expect(self, condition, message):
        self.checked += 1
        if not condition:
            self.errors.append(message)

    def finish(self, log):
        log.info("%s: %d checks, %d failures", self.name, self.checked, len(self.errors))
        for message in self.errors[:10]:
            log.error("%s: %s", self.name, message)
        assert self.checked > 0, f"{self.name}: nothing was checked"
        assert not self.errors, f"{self.name}: {len(self.errors)} mismatches"


@cocotb.test()
async def test_mul(dut):
    """ck_mul against Python integer products."""
    rng = random.Random(SEED)
    cases = {}
    for a_w, b_w, kind in MULS:
        if kind == "exhaustive":
            a_low, a_high = signed_range(a_w)
            b_low, b_high = signed_range(b_w)
            pairs = [(a, b) for a in range(a_low, a_high + 1) for b in range(b_low, b_high + 1)]
        else:
            pairs = list(zip(operand_values(rng, a_w, 20000), operand_values(rng, b_w, 20000)))
        name = f"mul_{a_w}x{b_w}"
        write_words(name, [(to_unsigned(a, 32) << 32) | to_unsigned(b, 32) for a, b in pairs])
        cases[name] = (a_w, b_w, pairs)
        dut._log.info("%s: %d operand pairs (%s)", name, len(pairs), kind)

    await run_player(dut, "start_mul", "done_mul")

    for name, (a_w, b_w, pairs) in cases.items():
        checker = Checker(name)
        results = read_results(name)
        for i, (a, b) in enumerate(pairs):
            got = results[i + MUL_LATENCY]
            got = None if got is None else to_signed(got, a_w + b_w)
            checker.expect(got == a * b, f"{a} * {b}: got {got}, expected {a * b}")
        checker.finish(dut._log)


@cocotb.test()
async def test_cmul(dut):
    """ck_cmul against Python complex integer products, with and without conjugate."""
    rng = random.Random(SEED + 1)
    cases = {}
    for a_w, b_w in CMULS:
        count = 20000
        vectors = list(
            zip(
                [rng.randint(0, 1) for _ in range(count)],
                operand_values(rng, a_w, count),
                operand_values(rng, a_w, count),
                operand_values(rng, b_w, count),
                operand_values(rng, b_w, count),
            )
        )
        name = f"cmul_{a_w}x{b_w}"
        words = [
            (conj << 96)
            | (to_unsigned(a_re, 24) << 72)
            | (to_unsigned(a_im, 24) << 48)
            | (to_unsigned(b_re, 24) << 24)
            | to_unsigned(b_im, 24)
            for conj, a_re, a_im, b_re, b_im in vectors
        ]
        write_words(name, words)
        cases[name] = (a_w, b_w, vectors)
        dut._log.info("%s: %d vectors", name, count)

    await run_player(dut, "start_cmul", "done_cmul")

    for name, (a_w, b_w, vectors) in cases.items():
        checker = Checker(name)
        width = a_w + b_w + 1
        results = read_results(name)
        for i, (conj, a_re, a_im, b_re, b_im) in enumerate(vectors):
            b_im_used = -b_im if conj else b_im
            expected_re = a_re * b_re - a_im * b_im_used
            expected_im = a_re * b_im_used + a_im * b_re
            got = results[i + CMUL_LATENCY]
            if got is None:
                checker.expect(False, f"vector {i}: unknown output")
                continue
            got_re = to_signed(got >> width, width)
            got_im = to_signed(got, width)
            checker.expect(
                (got_re, got_im) == (expected_re, expected_im),
                f"vector {i} conj {conj}: got ({got_re}, {got_im}), expected ({expected_re}, {expected_im})",
            )
        checker.finish(dut._log)


CORDIC_ANGLE_TABLE = [
    524288, 309505, 163534, 83012, 41667, 20854, 10430, 5215, 2608, 1304,
    652, 326, 163, 81, 41, 20, 10, 5, 3, 1,
]


def cordic_reference(x_in, y_in, iterations):
    """Bit-exact angle and magnitude from the algorithm in the arithmetic specification."""
    guard = CORDIC_XY_GUARD
    quarter = 1 << (CORDIC_Z_W - 2)
    if x_in >= 0:
        x, y, z = x_in << guard, y_in << guard, 0
    elif y_in >= 0:
        x, y, z = y_in << guard, -x_in << guard, quarter
    else:
        x, y, z = -y_in << guard, x_in << guard, -quarter
    for i in range(iterations):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + CORDIC_ANGLE_TABLE[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - CORDIC_ANGLE_TABLE[i]
    angle_guard = CORDIC_Z_W - ANGLE_W
    angle = to_signed((z + (1 << (angle_guard - 1))) >> angle_guard, ANGLE_W)
    magnitude = (x + (1 << (guard - 1))) >> guard
    return angle, magnitude


def cordic_gain(iterations):
    return math.prod(math.sqrt(1 + 2.0 ** (-2 * i)) for i in range(iterations))


def cordic_angle_bound(iterations, magnitude):
    """Angle error bound in turns, as stated in the arithmetic specification."""
    residual = math.atan(2.0 ** (1 - iterations)) / (2 * math.pi)
    table = iterations * 2.0 ** -(CORDIC_Z_W + 1)
    datapath = (iterations + 1) * math.sqrt(2) / (
        2 * math.pi * cordic_gain(iterations) * magnitude * 2**CORDIC_XY_GUARD
    )
    return residual + table + datapath + 2.0 ** -(ANGLE_W + 1)


def cordic_magnitude_bound(iterations, magnitude):
    """Magnitude error bound in input LSBs, as stated in the arithmetic specification."""
    residual = math.atan(2.0 ** (1 - iterations))
    gain = cordic_gain(iterations)
    return gain * magnitude * residual**2 / 2 + gain * (iterations + 1) * math.sqrt(2) * 2.0**-CORDIC_XY_GUARD + 0.5


@cocotb.test()
async def test_cordic(dut):
    """ck_cordic_vec angle against math.atan2 and magnitude against the scaled hypotenuse."""
    rng = random.Random(SEED + 2)
    cases = {}
    for in_w, iterations in CORDICS:
        low, high = signed_range(in_w)
        vectors = [(x, y) for x in (low, -1, 0, 1, high) for y in (low, -1, 0, 1, high)]
        for _ in range(20000):
            # Spread magnitudes over the whole range
            scale = 1 << rng.randint(0, in_w - 1)
            x = max(low, min(high, rng.randint(-scale, scale)))
            y = max(low, min(high, rng.randint(-scale, scale)))
            vectors.append((x, y))
        name = f"cordic_{in_w}_{iterations}"
        write_words(name, [(to_unsigned(x, 32) << 32) | to_unsigned(y, 32) for x, y in vectors])
        cases[name] = (in_w, iterations, vectors)
        dut._log.info("%s: %d vectors", name, len(vectors))

    await run_player(dut, "start_cordic", "done_cordic")

    for name, (in_w, iterations, vectors) in cases.items():
        checker = Checker(name)
        exact = Checker(name + " bit exact")
        gain = cordic_gain(iterations)
        results = read_results(name)
        worst_angle = 0.0
        worst_magnitude = 0.0
        for i, (x, y) in enumerate(vectors):
            got = results[i + iterations + CORDIC_EXTRA_LATENCY]
            if got is None:
                checker.expect(False, f"({x}, {y}): unknown output")
                continue
            angle_code = to_signed(got >> (in_w + 2), ANGLE_W)
            angle = angle_code / 2**ANGLE_W
            magnitude = to_signed(got, in_w + 2)
            expected = cordic_reference(x, y, iterations)
            exact.expect((angle_code, magnitude) == expected, f"({x}, {y}): got {(angle_code, magnitude)}, expected {expected}")
            true_magnitude = math.hypot(x, y)
            magnitude_error = abs(magnitude - gain * true_magnitude)
            magnitude_bound = cordic_magnitude_bound(iterations, true_magnitude)
            worst_magnitude = max(worst_magnitude, magnitude_error / magnitude_bound)
            checker.expect(
                magnitude_error <= magnitude_bound,
                f"({x}, {y}): magnitude {magnitude}, expected {gain * true_magnitude:.2f} +- {magnitude_bound:.2f}",
            )
            if x == 0 and y == 0:
                continue
            angle_error = abs((angle - math.atan2(y, x) / (2 * math.pi) + 0.5) % 1.0 - 0.5)
            angle_bound = cordic_angle_bound(iterations, true_magnitude)
            worst_angle = max(worst_angle, angle_error / angle_bound)
            checker.expect(
                angle_error <= angle_bound,
                f"({x}, {y}): angle error {angle_error * 2**ANGLE_W:.3f} LSB above {angle_bound * 2**ANGLE_W:.3f}",
            )
        dut._log.info(
            "%s: worst angle error %.2f of its bound, worst magnitude error %.2f of its bound",
            name,
            worst_angle,
            worst_magnitude,
        )
        exact.finish(dut._log)
        checker.finish(dut._log)


def sincos_reference(phase):
    """Bit-exact sine and cosine from the generator's table and the specified rounding."""
    table = gen_sine_rom.sine_table()
    frac_bits = 7
    quadrant = phase >> 14
    index = (phase >> frac_bits) & 0x7F
    frac = phase & 0x7F
    half = 1 << (frac_bits - 1)
    sine = table[index] + (((table[index + 1] - table[index]) * frac + half) >> frac_bits)
    mirror = 128 - index
    cosine = table[mirror] + (((table[mirror - 1] - table[mirror]) * frac + half) >> frac_bits)
    return {
        0: (cosine, sine),
        1: (-sine, cosine),
        2: (-cosine, -sine),
        3: (sine, -cosine),
    }[quadrant]


SINCOS_ERROR_BOUND = 1.5


@cocotb.test()
async def test_sincos(dut):
    """ck_sincos over every phase, against the table model and against math.sin."""
    phases = list(range(1 << ANGLE_W))
    write_words("sincos", phases)
    dut._log.info("sincos: %d phases", len(phases))

    await run_player(dut, "start_sincos", "done_sincos")

    exact = Checker("sincos table model")
    accuracy = Checker("sincos accuracy")
    results = read_results("sincos")
    worst = 0.0
    for phase in phases:
        got = results[phase + SINCOS_LATENCY]
        if got is None:
            exact.expect(False, f"phase {phase}: unknown output")
            continue
        got_cos = to_signed(got >> 16, 16)
        got_sin = to_signed(got, 16)
        expected = sincos_reference(phase)
        exact.expect((got_cos, got_sin) == expected, f"phase {phase}: got ({got_cos}, {got_sin}), expected {expected}")
        theta = 2 * math.pi * phase / (1 << ANGLE_W)
        error = max(abs(got_cos - 16384 * math.cos(theta)), abs(got_sin - 16384 * math.sin(theta)))
        worst = max(worst, error)
        accuracy.expect(error <= SINCOS_ERROR_BOUND, f"phase {phase}: error {error:.3f} LSB")
    dut._log.info("sincos: worst error %.3f LSB, bound %.1f", worst, SINCOS_ERROR_BOUND)
    exact.finish(dut._log)
    accuracy.finish(dut._log)


# Name, depth, width and area in whole square microns from the PDK's Liberty files
MACROS_1R1W = [("fakeregfile_128x64", 128, 64, 275), ("fakeregfile_64x64", 64, 64, 229), ("fakeregfile_32x46", 32, 46, 82)]
MACROS_1P = [("fakeram7_256x32", 256, 32, 344), ("fakeram7_128x64", 128, 64, 344), ("fakeram_256x64", 256, 64, 688)]


def expected_mapping(depth, width, macros):
    """Flops up to 4096 bits, else the macro of least area, then of fewest tiles."""
    if depth * width <= 4096:
        return None
    options = []
    for order, (name, tile_depth, tile_width, area) in enumerate(macros):
        rows = -(-depth // tile_depth)
        cols = -(-width // tile_width)
        options.append((rows * cols * area, rows * cols, order, name, rows, cols))
    _, _, _, name, rows, cols = min(options)
    return name, rows, cols


def check_mapping(dut, checker, wrapper, macros, depth, width):
    mapping = expected_mapping(depth, width, macros)
    if mapping is None:
        checker.expect(hasattr(wrapper, "g_flops"), f"{depth}x{width}: expected flops")
        return "flops"
    name, rows, cols = mapping
    block = "g_" + name.split("_")[-1]
    for r in range(rows):
        for c in range(cols):
            col = wrapper.g_macros.g_row[r].g_col[c]
            checker.expect(hasattr(col, block), f"{depth}x{width}: tile ({r}, {c}) is not {name}")
    return f"{rows} x {cols} {name}"


def ram_address(rng, depth, hot):
    return rng.choice(hot) if rng.random() < 0.5 else rng.randrange(depth)


def ram_1r1w_vectors(rng, depth, width, count):
    hot = [rng.randrange(depth) for _ in range(4)] + [0, depth - 1]
    vectors = []
    for _ in range(count):
        wr_en = rng.random() < 0.6
        rd_en = rng.random() < 0.6
        wr_addr = ram_address(rng, depth, hot)
        rd_addr = wr_addr if rng.random() < 0.15 else ram_address(rng, depth, hot)
        vectors.append((wr_en, wr_addr, rng.getrandbits(width), rd_en, rd_addr))
    return vectors


def ram_1p_vectors(rng, depth, width, count):
    hot = [rng.randrange(depth) for _ in range(4)] + [0, depth - 1]
    vectors = []
    for _ in range(count):
        en = rng.random() < 0.8
        we = rng.random() < 0.5
        vectors.append((en, we, ram_address(rng, depth, hot), rng.getrandbits(width)))
    return vectors


@cocotb.test()
async def test_ram(dut):
    """RAM wrappers, flops and macro tiles, against a Python scoreboard."""
    rng = random.Random(SEED + 3)
    cases = {}
    for depth, width in RAMS_1R1W:
        name = f"ram_1r1w_{depth}x{width}"
        vectors = ram_1r1w_vectors(rng, depth, width, 4000)
        words = [
            (data << 64) | (int(wr_en) << 48) | (wr_addr << 32) | (int(rd_en) << 16) | rd_addr
            for wr_en, wr_addr, data, rd_en, rd_addr in vectors
        ]
        write_words(name, words)
        cases[name] = ("1r1w", depth, width, vectors)
    for depth, width in RAMS_1P:
        name = f"ram_1p_{depth}x{width}"
        vectors = ram_1p_vectors(rng, depth, width, 4000)
        words = [(data << 64) | (int(we) << 17) | (int(en) << 16) | addr for en, we, addr, data in vectors]
        write_words(name, words)
        cases[name] = ("1p", depth, width, vectors)
    dut._log.info("ram: %d arrays, 4000 cycles each", len(cases))

    await run_player(dut, "start_ram", "done_ram")

    for index, (name, (kind, depth, width, vectors)) in enumerate(cases.items()):
        checker = Checker(name)
        if kind == "1r1w":
            mapping = check_mapping(dut, checker, dut.g_ram_1r1w[index].u_dut, MACROS_1R1W, depth, width)
        else:
            mapping = check_mapping(dut, checker, dut.g_ram_1p[index - len(RAMS_1R1W)].u_dut, MACROS_1P, depth, width)
        dut._log.info("%s: mapped to %s", name, mapping)
        results = read_results(name)
        memory = {}
        collisions = 0
        for i, vector in enumerate(vectors):
            if kind == "1r1w":
                wr_en, wr_addr, data, rd_en, rd_addr = vector
                read_addr = rd_addr if rd_en else None
                write_addr = wr_addr if wr_en else None
            else:
                en, we, addr, data = vector
                read_addr = addr if en and not we else None
                write_addr = addr if en and we else None
            # Read the word held before this cycle's write
            if read_addr is not None and read_addr in memory:
                collisions += int(read_addr == write_addr)
                got = results[i + RAM_LATENCY]
                checker.expect(
                    got == memory[read_addr],
                    f"cycle {i} read {read_addr}: got {got}, expected {memory[read_addr]:x}",
                )
            if write_addr is not None:
                memory[write_addr] = data
        if kind == "1r1w":
            dut._log.info("%s: %d same-address read and write cycles", name, collisions)
        checker.finish(dut._log)
