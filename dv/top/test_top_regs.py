"""Register tests through the receiver's APB port."""

import random

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from ck_model import air, chest
from ck_model.enable import DRAIN_CYCLES
from top_apb import Timed, accesses_at, current_cycle, wait_for_cycle
from top_env import NUM_ANT, REGS, Apb, Runner, check_assertions, idle_inputs, reset, start

BUILD_MASK = (1 << NUM_ANT) - 1

# Smoothing window sets, one window per half-width h of taps 0 to SMOOTH_HALF
SMOOTH_SETS = REGS.SMOOTH_SETS
SMOOTH_WINDOWS = REGS.SMOOTH_HALF + 1
SMOOTH_TAPS = REGS.SMOOTH_HALF + 1
TAP_ADDRESSES = [REGS.tap_address(s, h, j) for s in range(SMOOTH_SETS) for h in range(SMOOTH_WINDOWS)
                 for j in range(SMOOTH_TAPS)]
COUNTERS = [0, 1, 2, 3, 4, 5, 6, 8, 9, 10, 11]

# Writable bits of every read-write register
RW_MASKS = {
    REGS.REG_CTRL: REGS.CTRL_ENABLE,
    REGS.REG_IRQ_EN: REGS.STATUS_ALL,
    REGS.REG_PKT: REGS.PKT_CP_LONG | REGS.PKT_ANT_MASK_MASK | REGS.PKT_NUM_DATA_MASK,
    REGS.REG_FFT: REGS.FFT_SHIFT_MASK,
    REGS.REG_TIMING0: REGS.TIMING0_NC_MASK | REGS.TIMING0_BACKOFF_MASK | REGS.TIMING0_TOL_MASK
    | REGS.TIMING0_PEAK_MASK,
    REGS.REG_TIMING1: REGS.TIMING1_OFFSET_MASK | REGS.TIMING1_LEN_MASK,
    REGS.REG_TRACK: 0x3FFFF,
    REGS.REG_EQ: REGS.EQ_OUT_SCALE_MASK | REGS.EQ_WEIGHT_SCALE_MASK,
    REGS.REG_SMOOTH: REGS.SMOOTH_EN,
    REGS.REG_SMOOTH_THR: REGS.SMOOTH_THR1_MASK | REGS.SMOOTH_THR2_MASK,
    REGS.REG_DET0: 0xFFFFFF,
    REGS.REG_DET1: REGS.DET1_ACC_LEN_MASK | REGS.DET1_FALL_TIMEOUT_MASK,
}
# Every tap of every window is in use, the one-sided ones included
RW_MASKS.update({address: REGS.SMOOTH_TAP_MASK for address in TAP_ADDRESSES})

TABLE_WORDS = (
    [REGS.REG_SHORT_COEF(w) for w in range(REGS.SHORT_COEF_WORDS)]
    + [REGS.REG_LONG_COEF(w) for w in range(REGS.LONG_COEF_WORDS)]
    + [REGS.REG_LONG_QPSK(w) for w in range(REGS.LONG_QPSK_WORDS)]
    + [REGS.REG_PILOT(n) for n in range(REGS.NUM_PILOTS)]
)
TABLE_MASKS = {address: 0xFFFFFFFF for address in TABLE_WORDS}
TABLE_MASKS.update({REGS.REG_PILOT(n): REGS.PILOT_BIN_MASK | REGS.PILOT_QPSK_MASK for n in range(REGS.NUM_PILOTS)})

RESULTS = [REGS.REG_RES_COARSE, REGS.REG_RES_RESIDUAL, REGS.REG_RES_THETA1, REGS.REG_RES_THETA2,
           REGS.REG_RES_ESTIMATE, REGS.REG_RES_EXP, REGS.REG_RES_SLIPS, REGS.REG_RES_FAIL, REGS.REG_RES_SMOOTH]
READ_ONLY = [REGS.REG_ID, REGS.REG_STATE, REGS.REG_IRQ_PENDING] + RESULTS + [REGS.REG_CNT(n) for n in COUNTERS]
WRITE_ONLY = [REGS.REG_COMMIT, REGS.REG_CNT_CLEAR]

# Addresses between and beyond the mapped ones, and unaligned ones
UNMAPPED = [0x01C, 0x040, 0x0A4, 0x0BC, 0x0C8, 0x0FC, 0x124, 0x138, 0x15C, 0x170, 0x3FC,
            REGS.REG_SMOOTH_TAP(0, SMOOTH_TAPS), REGS.REG_SMOOTH_TAP(8, 15), REGS.REG_SMOOTH_TAP(8, 15) + 4,
            REGS.REG_SMOOTH_SET_TAP(2, 8, 8) + 4, 0xBFC, 0xC00,
            0x420, 0x4FC, 0x680, 0x6FC, 0x740, 0x7FC, 0xFFC, 0x005, 0x402, 0x703]


def reset_values():
    """Reset value of every register, from the register map document."""
    values = {
        REGS.REG_ID: REGS.ID_MAGIC << REGS.ID_MAGIC_SHIFT | 1 << REGS.ID_VERSION_SHIFT | NUM_ANT,
        REGS.REG_CTRL: 0,
        REGS.REG_COMMIT: 0,
        REGS.REG_STATE: 0,
        REGS.REG_STATUS: 0,
        REGS.REG_IRQ_EN: 0,
        REGS.REG_IRQ_PENDING: 0,
        REGS.REG_PKT: BUILD_MASK << REGS.PKT_ANT_MASK_SHIFT | 8 << REGS.PKT_NUM_DATA_SHIFT,
        REGS.REG_FFT: 0x155,
        REGS.REG_TIMING0: 56 << REGS.TIMING0_NC_SHIFT | 8 << REGS.TIMING0_BACKOFF_SHIFT
        | 16 << REGS.TIMING0_TOL_SHIFT | 64 << REGS.TIMING0_PEAK_SHIFT,
        REGS.REG_TIMING1: (-32 & REGS.TIMING1_OFFSET_MASK) | 480 << REGS.TIMING1_LEN_SHIFT,
        REGS.REG_TRACK: 1 << REGS.TRACK_PHASE_GAIN_SHIFT | 3 << REGS.TRACK_FREQ_GAIN_SHIFT
        | 1 << REGS.TRACK_SLOPE_GAIN_SHIFT | 4 << REGS.TRACK_RATE_GAIN_SHIFT | REGS.TRACK_NCO_EN | REGS.TRACK_SLIP_EN,
        REGS.REG_EQ: 45 << REGS.EQ_OUT_SCALE_SHIFT | 16 << REGS.EQ_WEIGHT_SCALE_SHIFT,
        REGS.REG_SMOOTH: REGS.SMOOTH_EN,
        REGS.REG_SMOOTH_THR: 64946 << REGS.SMOOTH_THR1_SHIFT | 64555 << REGS.SMOOTH_THR2_SHIFT,
        REGS.REG_DET0: 128 << REGS.DET0_PLATEAU_FRAC_SHIFT | 32 << REGS.DET0_PLATEAU_HOLD_SHIFT
        | 20 << REGS.DET0_CONFIRM_FRAC_SHIFT,
        REGS.REG_DET1: 512 << REGS.DET1_ACC_LEN_SHIFT | 1152 << REGS.DET1_FALL_TIMEOUT_SHIFT,
        REGS.REG_CNT_CLEAR: 0,
    }
    taps = chest.reset_taps()
    for s, h, j in np.ndindex(taps.shape):
        values[REGS.tap_address(s, h, j)] = int(taps[s, h, j]) & REGS.SMOOTH_TAP_MASK
    for address in RESULTS:
        values[address] = 0
    for n in COUNTERS:
        values[REGS.REG_CNT(n)] = 0
    for address in TABLE_WORDS:
        values[address] = 0
    return values


def pilot_words(bins=None, codes=None):
    tables = air.make_tables()
    bins = [int(b) % 512 for b in (tables.pilot_bins if bins is None else bins)]
    codes = [int(c) for c in (tables.pilot_qpsk if codes is None else codes)]
    return [b | c << REGS.PILOT_QPSK_SHIFT for b, c in zip(bins, codes)]


async def load_pilots(apb, words):
    for n, word in enumerate(words):
        await apb.write_ok(REGS.REG_PILOT(n), word)


async def clear_status(apb):
    await apb.write_ok(REGS.REG_STATUS, REGS.STATUS_ALL)


async def clear_enable(dut, what):
    """Clear ENABLE with the access phase two cycles ahead and return that cycle (w)."""
    disable = await current_cycle(dut) + 2
    [(error, _)] = await accesses_at(dut, [Timed(disable, REGS.REG_CTRL, 0)], what)
    assert error == 0, f"{what}: CTRL write clearing ENABLE completed with pslverr"
    return disable


async def disable_and_drain(dut, what):
    """Clear ENABLE and return once the next access phase falls after the drain."""
    disable = await clear_enable(dut, what)
    await wait_for_cycle(dut, disable + DRAIN_CYCLES, what)


async def compare_all(dut, apb, expected, what):
    wrong = []
    for address, value in sorted(expected.items()):
        data, error = await apb.read(address)
        if error or data != value:
            wrong.append(f"{address:#05x}: read {data:#010x} pslverr {error}, expected {value:#010x}")
    for line in wrong:
        dut._log.error(f"{what}: {line}")
    assert not wrong, f"{what}: {len(wrong)} registers wrong, first {wrong[0] if wrong else ''}"
    dut._log.info(f"{what}: {len(expected)} registers match")


async def try_commit(apb, settings):
    """Write the staged registers given, commit, and tell whether the set was accepted."""
    for address, value in settings.items():
        await apb.write_ok(address, value)
    await clear_status(apb)
    await apb.write_ok(REGS.REG_COMMIT, REGS.COMMIT_COMMIT)
    status = await apb.read_ok(REGS.REG_STATUS)
    return not status & REGS.STATUS_CFG_ERR


def staged(cp_long=0, num_data=8, ant_mask=BUILD_MASK, nc=32, backoff=16, tol=16, peak=64,
           offset=-32, length=256):
    return {
        REGS.REG_PKT: cp_long | ant_mask << REGS.PKT_ANT_MASK_SHIFT | num_data << REGS.PKT_NUM_DATA_SHIFT,
        REGS.REG_TIMING0: nc << REGS.TIMING0_NC_SHIFT | backoff << REGS.TIMING0_BACKOFF_SHIFT
        | tol << REGS.TIMING0_TOL_SHIFT | peak << REGS.TIMING0_PEAK_SHIFT,
        REGS.REG_TIMING1: (offset & REGS.TIMING1_OFFSET_MASK) | length << REGS.TIMING1_LEN_SHIFT,
    }


@cocotb.test()
async def reset_value_of_every_register(dut):
    """Every mapped register reads its documented reset value and the interrupt is low."""
    apb = await start(dut)
    await compare_all(dut, apb, reset_values(), "reset values")
    assert int(dut.irq.value) == 0, "irq high after reset"
    await check_assertions(dut)


@cocotb.test()
async def access_types(dut):
    """Read-write, read-only, write-only and table registers, reserved bits and unmapped addresses."""
    apb = await start(dut)
    values = reset_values()

    # Write ones and zeros to every read-write register but the enable
    for address, mask in sorted(RW_MASKS.items()):
        if address == REGS.REG_CTRL:
            continue
        await apb.write_ok(address, 0xFFFFFFFF)
        data = await apb.read_ok(address)
        assert data == mask, f"RW {address:#05x}: all ones read {data:#010x}, expected {mask:#010x}"
        await apb.write_ok(address, 0)
        data = await apb.read_ok(address)
        assert data == 0, f"RW {address:#05x}: zero read {data:#010x}"
        await apb.write_ok(address, values[address])
    dut._log.info(f"access types: {len(RW_MASKS) - 1} read-write registers hold their fields only")

    # Write every table word while disabled
    rng = random.Random(11)
    patterns = {address: rng.getrandbits(32) for address in TABLE_WORDS}
    for address, pattern in patterns.items():
        await apb.write_ok(address, pattern)
    for address, pattern in patterns.items():
        data = await apb.read_ok(address)
        expected = pattern & TABLE_MASKS[address]
        assert data == expected, f"RWT {address:#05x}: read {data:#010x}, expected {expected:#010x}"
    dut._log.info(f"access types: {len(TABLE_WORDS)} table words written and read while disabled")

    # Refuse writes to read-only registers
    for address in READ_ONLY:
        before = await apb.read_ok(address)
        error = await apb.write(address, ~before & 0xFFFFFFFF)
        assert error == 1, f"RO {address:#05x}: write without pslverr"
        after = await apb.read_ok(address)
        assert after == before, f"RO {address:#05x}: changed from {before:#010x} to {after:#010x}"
    status = await apb.read_ok(REGS.REG_STATUS)
    assert status == 0, f"refused RO writes changed STATUS to {status:#x}"
    dut._log.info(f"access types: {len(READ_ONLY)} read-only registers refuse writes")

    # Read write-only registers as zero
    for address in WRITE_ONLY:
        data, error = await apb.read(address)
        assert error == 0 and data == 0, f"WO {address:#05x}: read {data:#010x} pslverr {error}"

    # Refuse unmapped addresses without touching neighbours
    before = {address: await apb.read_ok(address) for address in RW_MASKS}
    for address in UNMAPPED:
        _, error = await apb.read(address)
        assert error == 1, f"unmapped read {address:#05x} without pslverr"
        error = await apb.write(address, 0xFFFFFFFF)
        assert error == 1, f"unmapped write {address:#05x} without pslverr"
    after = {address: await apb.read_ok(address) for address in RW_MASKS}
    changed = [f"{a:#05x}" for a in before if before[a] != after[a]]
    assert not changed, f"unmapped writes changed {changed}"
    dut._log.info(f"access types: {len(UNMAPPED)} unmapped or unaligned addresses refused")
    await check_assertions(dut)


@cocotb.test()
async def smoothing_words_hold_their_own_values(dut):
    """Every smoothing tap of the three sets and both thresholds hold a value of their own, then reset."""
    apb = await start(dut)

    # Write a different tap value to every word, so that an aliased decode shows
    rng = random.Random(23)
    values = rng.sample(range(1 << 12), len(TAP_ADDRESSES))
    written = dict(zip(TAP_ADDRESSES, values))
    written[REGS.REG_SMOOTH_THR] = 0x1234 << REGS.SMOOTH_THR1_SHIFT | 0xFEDC << REGS.SMOOTH_THR2_SHIFT
    for address, value in written.items():
        await apb.write_ok(address, value)
    await compare_all(dut, apb, written, "smoothing words")

    # Read the reset values back after a reset
    await reset(dut)
    expected = reset_values()
    await compare_all(dut, apb, {address: expected[address] for address in written}, "smoothing words after reset")
    await check_assertions(dut)


@cocotb.test()
async def byte_strobes(dut):
    """pstrb selects the bytes a write changes, on staged, live, table and W1C registers."""
    apb = await start(dut)
    rng = random.Random(17)
    targets = [REGS.REG_TIMING0, REGS.REG_TIMING1, REGS.REG_DET0, REGS.REG_DET1, REGS.REG_IRQ_EN,
               REGS.REG_LONG_COEF(5), REGS.REG_PILOT(3)]
    masks = dict(RW_MASKS)
    masks.update(TABLE_MASKS)
    shadow = {address: await apb.read_ok(address) for address in targets}

    # Write random data with random strobes and follow a shadow copy
    for step in range(60):
        address = rng.choice(targets)
        data = rng.getrandbits(32)
        strobe = rng.randrange(16)
        await apb.write_ok(address, data, strobe)
        bytes_mask = sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)
        shadow[address] = (shadow[address] & ~bytes_mask | data & bytes_mask) & masks[address]
        read = await apb.read_ok(address)
        assert read == shadow[address], (
            f"step {step}: {address:#05x} <- {data:#010x} pstrb {strobe:#x}: read {read:#010x}, "
            f"expected {shadow[address]:#010x}")
    dut._log.info("byte strobes: 60 partial writes followed")

    # Leave a commit without its byte out of the check
    await apb.write_ok(REGS.REG_PKT, BUILD_MASK << REGS.PKT_ANT_MASK_SHIFT)
    await clear_status(apb)
    await apb.write_ok(REGS.REG_COMMIT, 0xFFFFFFFF, strobe=0b1110)
    status = await apb.read_ok(REGS.REG_STATUS)
    assert status == 0, "COMMIT written without byte 0 ran the check"
    await apb.write_ok(REGS.REG_COMMIT, REGS.COMMIT_COMMIT, strobe=0b0001)
    status = await apb.read_ok(REGS.REG_STATUS)
    assert status & REGS.STATUS_CFG_ERR, "COMMIT with byte 0 did not refuse a zero symbol count"

    # Keep a status bit whose byte is not strobed
    await apb.write_ok(REGS.REG_STATUS, REGS.STATUS_ALL, strobe=0b1110)
    status = await apb.read_ok(REGS.REG_STATUS)
    assert status & REGS.STATUS_CFG_ERR, "W1C without byte 0 cleared CFG_ERR"
    await apb.write_ok(REGS.REG_STATUS, REGS.STATUS_CFG_ERR, strobe=0b0001)
    status = await apb.read_ok(REGS.REG_STATUS)
    assert status == 0, f"W1C with byte 0 left STATUS {status:#x}"
    dut._log.info("byte strobes: COMMIT and STATUS honour pstrb")
    await check_assertions(dut)


def commit_cases():
    """Each commit rule at its boundary, as (name, staged settings, accepted)."""
    other_antenna = 0b10
    period = {0: 576, 1: 640}
    cases = [
        ("defaults", staged(), True),
        ("num_data 0", staged(num_data=0), False),
        ("num_data 1", staged(num_data=1), True),
        ("num_data 1023", staged(num_data=1023), True),
        ("ant_mask 0", staged(ant_mask=0), False),
        ("ant_mask antenna 0", staged(ant_mask=1), True),
        ("ant_mask antenna 1", staged(ant_mask=other_antenna), NUM_ANT > 1),
        ("ant_mask antenna 3", staged(ant_mask=0b1000), NUM_ANT > 3),
        ("ant_mask all four", staged(ant_mask=0xF), NUM_ANT == 4),
        ("nc 0", staged(nc=0), False),
        ("nc 1", staged(nc=1), True),
        ("nc 64 backoff 1", staged(nc=64, backoff=1), True),
        ("nc 65 backoff 0", staged(nc=65, backoff=0), False),
        ("nc 127 backoff 0", staged(nc=127, backoff=0), False),
        ("tol 64", staged(tol=64), True),
        ("tol 65", staged(tol=65), False),
        ("tol 127", staged(tol=127, length=1), False),
        ("cp 64 nc + backoff 65", staged(nc=32, backoff=33), True),
        ("cp 64 nc + backoff 66", staged(nc=32, backoff=34), False),
        ("cp 128 nc + backoff 129", staged(cp_long=1, nc=32, backoff=97), True),
        ("cp 128 nc + backoff 130", staged(cp_long=1, nc=32, backoff=98), False),
        ("backoff 255", staged(nc=1, backoff=255), False),
        ("search_len 0", staged(length=0), False),
        ("search_len 1", staged(length=1), True),
    ]
    for cp_long in (0, 1):
        for nc, tol in ((32, 16), (64, 64), (1, 0)):
            longest = period[cp_long] - nc - 2 * tol
            backoff = 0
            cases.append((f"cp_long {cp_long} nc {nc} tol {tol} search_len {longest}",
                          staged(cp_long=cp_long, nc=nc, backoff=backoff, tol=tol, length=longest), True))
            cases.append((f"cp_long {cp_long} nc {nc} tol {tol} search_len {longest + 1}",
                          staged(cp_long=cp_long, nc=nc, backoff=backoff, tol=tol, length=longest + 1), False))

    # Search length, back-off and tolerance together, which keeps the alignment buffer's margin for slips
    for cp_long, nc, backoff, tol in ((0, 1, 64, 0), (1, 2, 127, 0), (0, 8, 40, 20), (1, 1, 0, 64)):
        longest = min(period[cp_long] - nc - 2 * tol, period[cp_long] - backoff - tol)
        name = f"cp_long {cp_long} nc {nc} backoff {backoff} tol {tol} search_len"
        cases.append((f"{name} {longest}",
                      staged(cp_long=cp_long, nc=nc, backoff=backoff, tol=tol, length=longest), True))
        cases.append((f"{name} {longest + 1}",
                      staged(cp_long=cp_long, nc=nc, backoff=backoff, tol=tol, length=longest + 1), False))
    cases += [
        ("search_offset -256", staged(offset=-256), True),
        ("search_offset -257", staged(offset=-257), False),
        ("search_offset 255", staged(offset=255), True),
        ("search_offset 256", staged(offset=256), False),
        ("search_offset -2048", staged(offset=-2048), False),
        ("search_offset 2047", staged(offset=2047), False),
    ]
    return cases


@cocotb.test()
async def commit_check(dut):
    """Every commit rule at its boundary, and a refused set leaves the committed set in force."""
    apb = await start(dut)
    failures = []
    cases = commit_cases()
    for name, settings, accepted in cases:
        seen = await try_commit(apb, settings)
        if seen != accepted:
            failures.append(f"{name}: {'accepted' if seen else 'refused'}, expected "
                            f"{'accepted' if accepted else 'refused'}")
            dut._log.error(f"commit check: {failures[-1]}")
    dut._log.info(f"commit check: {len(cases) - len(failures)} of {len(cases)} cases as documented")

    # Accept CP 128 with Nc 48 and back-off 64, then refuse CP 64 alone
    accepted = await try_commit(apb, staged(cp_long=1, nc=48, backoff=64))
    if not accepted:
        failures.append("CP 128, Nc 48, back-off 64 refused")
    await clear_status(apb)
    await apb.write_ok(REGS.REG_PKT, BUILD_MASK << REGS.PKT_ANT_MASK_SHIFT | 8 << REGS.PKT_NUM_DATA_SHIFT)
    await apb.write_ok(REGS.REG_COMMIT, REGS.COMMIT_COMMIT)
    status = await apb.read_ok(REGS.REG_STATUS)
    if not status & REGS.STATUS_CFG_ERR:
        failures.append("CP changed to 64 alone after CP 128, Nc 48, back-off 64 was accepted")
    timing0 = await apb.read_ok(REGS.REG_TIMING0)
    assert timing0 & REGS.TIMING0_BACKOFF_MASK == 64 << REGS.TIMING0_BACKOFF_SHIFT, "staged back-off lost"

    # Accept again once the back-off fits
    if not await try_commit(apb, staged(cp_long=0, nc=48, backoff=16)):
        failures.append("CP 64, Nc 48, back-off 16 refused after a refused set")
    assert not failures, f"{len(failures)} commit cases wrong: " + "; ".join(failures)
    await check_assertions(dut)


@cocotb.test()
async def tables_refused_while_enabled(dut):
    """Table writes complete with pslverr and change nothing while enabled and in the drain after the disable,
    staged writes still land, and the table writes are accepted after the drain."""
    apb = await start(dut)
    await load_pilots(apb, pilot_words())
    rng = random.Random(23)
    samples = [REGS.REG_SHORT_COEF(0), REGS.REG_SHORT_COEF(7), REGS.REG_LONG_COEF(0), REGS.REG_LONG_COEF(63),
               REGS.REG_LONG_QPSK(0), REGS.REG_LONG_QPSK(31), REGS.REG_PILOT(0), REGS.REG_PILOT(15)]
    for address in samples[:6]:
        await apb.write_ok(address, rng.getrandbits(32))
    before = {address: await apb.read_ok(address) for address in samples}

    # Enable with a valid pilot table
    await clear_status(apb)
    await apb.write_ok(REGS.REG_CTRL, REGS.CTRL_ENABLE)
    ctrl = await apb.read_ok(REGS.REG_CTRL)
    status = await apb.read_ok(REGS.REG_STATUS)
    state = await apb.read_ok(REGS.REG_STATE)
    assert ctrl == REGS.CTRL_ENABLE and not status & REGS.STATUS_CFG_ERR, (
        f"enable with a valid pilot table refused: CTRL {ctrl:#x} STATUS {status:#x}")
    assert state & REGS.STATE_ENABLED, f"STATE {state:#x} does not show the receiver enabled"

    # Write every sampled table word while enabled
    for address in samples:
        error = await apb.write(address, ~before[address] & 0xFFFFFFFF)
        assert error == 1, f"table write {address:#05x} while enabled completed without pslverr"
    after = {address: await apb.read_ok(address) for address in samples}
    changed = [f"{a:#05x}" for a in samples if after[a] != before[a]]
    assert not changed, f"table words changed while enabled: {changed}"
    dut._log.info(f"tables: {len(samples)} table writes refused while enabled")

    # Write staged and live settings while enabled
    await apb.write_ok(REGS.REG_EQ, 0x1234)
    assert await apb.read_ok(REGS.REG_EQ) == 0x1234, "staged write while enabled lost"
    await apb.write_ok(REGS.REG_DET0, 0x102030)
    assert await apb.read_ok(REGS.REG_DET0) == 0x102030, "live write while enabled lost"

    # Refuse the same writes in the drain that follows the disable
    disable = await clear_enable(dut, "tables")
    for address in samples:
        error = await apb.write(address, after[address] ^ 0x5)
        assert error == 1, f"table write {address:#05x} in the drain completed without pslverr"
    assert int(dut.cycle.value) <= disable + DRAIN_CYCLES, "testbench: drain writes ran past the drain"
    drained = {address: await apb.read_ok(address) for address in samples}
    changed = [f"{a:#05x}" for a in samples if drained[a] != after[a]]
    assert not changed, f"table words changed in the drain: {changed}"
    dut._log.info(f"tables: {len(samples)} table writes refused in the drain after disable")

    # Accept the same writes once the drain has ended
    await wait_for_cycle(dut, disable + DRAIN_CYCLES, "tables")
    for address in samples:
        await apb.write_ok(address, after[address] ^ 0x5)
        assert await apb.read_ok(address) == (after[address] ^ 0x5) & TABLE_MASKS[address], (
            f"table write {address:#05x} after the drain lost")
    dut._log.info("tables: writes accepted again after the drain")
    await check_assertions(dut)


# First and last word of each table
TABLE_ENDS = {
    "SHORT_COEF": (REGS.REG_SHORT_COEF(0), REGS.REG_SHORT_COEF(REGS.SHORT_COEF_WORDS - 1)),
    "LONG_COEF": (REGS.REG_LONG_COEF(0), REGS.REG_LONG_COEF(REGS.LONG_COEF_WORDS - 1)),
    "LONG_QPSK": (REGS.REG_LONG_QPSK(0), REGS.REG_LONG_QPSK(REGS.LONG_QPSK_WORDS - 1)),
    "PILOT": (REGS.REG_PILOT(0), REGS.REG_PILOT(REGS.NUM_PILOTS - 1)),
}

# A cycle inside the drain for each table, counted from the disable
DRAIN_MIDDLES = {"SHORT_COEF": 257, "LONG_COEF": 512, "LONG_QPSK": 700, "PILOT": 1000}


class TableLock:
    """Table words and CTRL writes, and the table write rule of the interface specification.

    A table write is refused while ENABLE is set and in cycles w + 1 to w + 1024 after a write in cycle w
    that clears a set ENABLE. Every enable here is valid, so each write of ENABLE takes effect.
    """

    def __init__(self, words):
        self.words = dict(words)
        self.ctrl = []

    def refused(self, cycle):
        enabled = False
        drain_end = None
        for write_cycle, value in self.ctrl:
            if write_cycle >= cycle:
                break
            if enabled and not value & REGS.CTRL_ENABLE:
                drain_end = write_cycle + DRAIN_CYCLES
            enabled = bool(value & REGS.CTRL_ENABLE)
        return enabled or (drain_end is not None and cycle <= drain_end)

    def expect(self, access):
        """Expected pslverr and read data of an access; an accepted table write updates the words."""
        if access.address == REGS.REG_CTRL:
            self.ctrl.append((access.cycle, access.data))
            return 0, None
        if not access.write:
            return 0, self.words[access.address]
        if self.refused(access.cycle):
            return 1, None
        self.words[access.address] = access.data & TABLE_MASKS[access.address]
        return 0, None


def changed_word(address, value):
    """Another value of a table word; a pilot keeps its bin, so that the table stays valid for enable."""
    if address in TABLE_ENDS["PILOT"]:
        return value ^ 1 << REGS.PILOT_QPSK_SHIFT
    return ~value & TABLE_MASKS[address]


async def run_timed(dut, lock, steps, what):
    """Run (label, access) steps on their cycles and compare each response with the rule."""
    expected = [lock.expect(access) for _, access in steps]
    seen = await accesses_at(dut, [access for _, access in steps], what)
    wrong = []
    for (label, access), (error, data), (want_error, want_data) in zip(steps, seen, expected):
        kind = "write" if access.write else "read"
        if error != want_error or (want_data is not None and data != want_data):
            shown = "" if data is None or access.write else f" data {data:#010x}"
            wrong.append(f"{label}: {kind} {access.address:#05x} pslverr {error}{shown}, expected pslverr "
                         f"{want_error}" + ("" if want_data is None else f" data {want_data:#010x}"))
            dut._log.error(f"{what}: {wrong[-1]}")
    refusals = sum(1 for error, _ in expected if error)
    dut._log.info(f"{what}: {len(steps) - len(wrong)} of {len(steps)} accesses as the rule, {refusals} refusals")
    return wrong


@cocotb.test()
async def tables_refused_while_draining(dut):
    """Table writes at w + 2, inside and at w + 1024 of the drain are refused and change nothing, the same write
    at w + 1025 is accepted, a re-enable and second disable in the drain start a new drain, and reset ends one."""
    apb = await start(dut)
    await load_pilots(apb, pilot_words())
    rng = random.Random(31)
    ends = [address for pair in TABLE_ENDS.values() for address in pair]
    for address in ends:
        if address not in TABLE_ENDS["PILOT"]:
            await apb.write_ok(address, rng.getrandbits(32))
    lock = TableLock({address: await apb.read_ok(address) for address in ends})
    await clear_status(apb)
    wrong = []

    # Refuse a write while enabled, again at w + 2, inside the drain and at w + 1024, reading after each
    # An APB access takes two cycles, so w + 1024 and w + 1025 are probed in separate drains.
    probes = {}
    for table, (first, _) in TABLE_ENDS.items():
        enable = await current_cycle(dut) + 4
        disable = enable + 8
        middle = DRAIN_MIDDLES[table]
        flipped = ~lock.words[first] & 0xFFFFFFFF
        probes[table] = changed_word(first, lock.words[first])
        steps = [
            ("enable", Timed(enable, REGS.REG_CTRL, REGS.CTRL_ENABLE)),
            ("while enabled", Timed(enable + 4, first, flipped)),
            ("disable in w", Timed(disable, REGS.REG_CTRL, 0)),
            ("same write at w + 2", Timed(disable + 2, first, flipped)),
            ("w + 4", Timed(disable + 4, first, write=False)),
            (f"w + {middle}", Timed(disable + middle, first, flipped ^ 0x5A5A5A5A)),
            (f"w + {middle + 2}", Timed(disable + middle + 2, first, write=False)),
            ("w + 1024", Timed(disable + DRAIN_CYCLES, first, probes[table])),
            ("w + 1026", Timed(disable + DRAIN_CYCLES + 2, first, write=False)),
        ]
        wrong += await run_timed(dut, lock, steps, f"drain of {table} word {first:#05x}")

    # Accept the write refused at w + 1024 when it comes at w + 1025
    for table, (first, _) in TABLE_ENDS.items():
        enable = await current_cycle(dut) + 4
        disable = enable + 4
        steps = [
            ("enable", Timed(enable, REGS.REG_CTRL, REGS.CTRL_ENABLE)),
            ("disable in w", Timed(disable, REGS.REG_CTRL, 0)),
            ("w + 1023", Timed(disable + DRAIN_CYCLES - 1, first, probes[table])),
            ("same write at w + 1025", Timed(disable + DRAIN_CYCLES + 1, first, probes[table])),
            ("w + 1027", Timed(disable + DRAIN_CYCLES + 3, first, write=False)),
        ]
        wrong += await run_timed(dut, lock, steps, f"drain end of {table} word {first:#05x}")

    # Set ENABLE again in the drain and clear it, which starts a second drain from that write
    # The first pass probes the last cycle of each drain, the second the first cycle after it.
    word = TABLE_ENDS["LONG_COEF"][1]
    value = changed_word(word, lock.words[word])
    for after in (0, 1):
        enable = await current_cycle(dut) + 4
        first_disable = enable + 4
        second_disable = first_disable + 400
        end = DRAIN_CYCLES + after
        steps = [
            ("enable", Timed(enable, REGS.REG_CTRL, REGS.CTRL_ENABLE)),
            ("first disable in w", Timed(first_disable, REGS.REG_CTRL, 0)),
            ("w + 2", Timed(first_disable + 2, word, value)),
            ("enable again at w + 200", Timed(first_disable + 200, REGS.REG_CTRL, REGS.CTRL_ENABLE)),
            ("w + 202, enabled", Timed(first_disable + 202, word, value)),
            ("second disable in w2 = w + 400", Timed(second_disable, REGS.REG_CTRL, 0)),
            (f"w + {end}, in the second drain", Timed(first_disable + end, word, value)),
            (f"w + {end + 2}", Timed(first_disable + end + 2, word, write=False)),
            (f"w2 + {end}", Timed(second_disable + end, word, value)),
            (f"w2 + {end + 2}", Timed(second_disable + end + 2, word, write=False)),
        ]
        wrong += await run_timed(dut, lock, steps, f"second disable in the drain, probes at {end}")

    # Clear ENABLE again while it is clear, which starts no drain
    word = TABLE_ENDS["SHORT_COEF"][1]
    enable = await current_cycle(dut) + 4
    disable = enable + 4
    value = changed_word(word, lock.words[word])
    steps = [
        ("enable", Timed(enable, REGS.REG_CTRL, REGS.CTRL_ENABLE)),
        ("disable in w", Timed(disable, REGS.REG_CTRL, 0)),
        ("CTRL written 0 again at w + 600", Timed(disable + 600, REGS.REG_CTRL, 0)),
        ("w + 1023", Timed(disable + DRAIN_CYCLES - 1, word, value)),
        ("same write at w + 1025", Timed(disable + DRAIN_CYCLES + 1, word, value)),
        ("w + 1027", Timed(disable + DRAIN_CYCLES + 3, word, write=False)),
    ]
    wrong += await run_timed(dut, lock, steps, "clear of a clear ENABLE")

    # Compare every sampled word, and check that no enable was refused
    for address in ends:
        data = await apb.read_ok(address)
        if data != lock.words[address]:
            wrong.append(f"word {address:#05x} reads {data:#010x} at the end, expected {lock.words[address]:#010x}")
    status = await apb.read_ok(REGS.REG_STATUS)
    assert status == 0, f"STATUS {status:#x} after the drains, expected 0"
    assert not wrong, f"{len(wrong)} accesses against the table write rule: " + "; ".join(wrong)
    dut._log.info(f"drains: {len(ends)} table words as the rule, STATUS clear")

    # End a drain with a reset, after which a table write is accepted
    await apb.write_ok(REGS.REG_CTRL, REGS.CTRL_ENABLE)
    disable = await clear_enable(dut, "reset in the drain")
    await ClockCycles(dut.clk, 100)
    await reset(dut, cycles=2)
    word = TABLE_ENDS["LONG_QPSK"][0]
    await apb.write_ok(word, 0x12345678)
    assert int(dut.cycle.value) < disable + DRAIN_CYCLES, "testbench: write after reset ran past the drain"
    data = await apb.read_ok(word)
    assert data == 0x12345678, f"table write after a reset in the drain: {word:#05x} reads {data:#010x}"
    dut._log.info("drains: a table write after a reset in the drain is accepted")
    await check_assertions(dut)


def pilot_cases():
    good = [int(b) % 512 for b in air.make_tables().pilot_bins]
    cases = [("model pilots", good, True)]
    cases.append(("reset table, every pilot on DC", [0] * 16, False))
    for position, bin_number, accepted in ((0, 1, True), (15, 200, True), (5, 312, True), (9, 511, True),
                                           (3, 0, False), (4, 201, False), (12, 311, False), (7, 256, False)):
        bins = list(good)
        bins[position] = bin_number
        if bin_number in good and good.index(bin_number) != position:
            continue
        cases.append((f"pilot {position} on bin {bin_number}", bins, accepted))
    repeated = list(good)
    repeated[10] = repeated[2]
    cases.append(("pilots 2 and 10 on one bin", repeated, False))
    repeated = list(good)
    repeated[15] = repeated[14]
    cases.append(("pilots 14 and 15 on one bin", repeated, False))
    return cases


@cocotb.test()
async def enable_refused_for_invalid_pilots(dut):
    """Enable is refused with CFG_ERR for a pilot off the used band, on DC or repeated."""
    apb = await start(dut)
    failures = []
    cases = pilot_cases()
    for name, bins, accepted in cases:
        await load_pilots(apb, pilot_words(bins=bins, codes=[n % 4 for n in range(16)]))
        await clear_status(apb)
        await apb.write_ok(REGS.REG_CTRL, REGS.CTRL_ENABLE)
        ctrl = await apb.read_ok(REGS.REG_CTRL)
        status = await apb.read_ok(REGS.REG_STATUS)
        state = await apb.read_ok(REGS.REG_STATE)
        seen = bool(ctrl & REGS.CTRL_ENABLE)
        consistent = seen == bool(state & REGS.STATE_ENABLED) and seen != bool(status & REGS.STATUS_CFG_ERR)
        if seen != accepted or not consistent:
            failures.append(f"{name}: CTRL {ctrl:#x} STATE {state:#x} STATUS {status:#x}, expected "
                            f"{'accepted' if accepted else 'refused'}")
            dut._log.error(f"pilots: {failures[-1]}")

        # Let the drain after an accepted enable end before the next table is loaded
        if seen:
            await disable_and_drain(dut, "pilots")
    dut._log.info(f"pilots: {len(cases) - len(failures)} of {len(cases)} enable cases as documented")
    assert not failures, f"{len(failures)} enable cases wrong: " + "; ".join(failures)
    await check_assertions(dut)


@cocotb.test()
async def status_and_interrupt(dut):
    """STATUS is write-one-to-clear, IRQ_PENDING is STATUS and IRQ_EN, and irq follows it."""
    apb = await start(dut)
    runner = Runner(dut, "status")
    run_id = await runner.run()
    start_cycle = int(dut.cycle.value)

    # Raise CFG_ERR with the interrupt masked
    await apb.write_ok(REGS.REG_PKT, BUILD_MASK << REGS.PKT_ANT_MASK_SHIFT)
    await apb.write_ok(REGS.REG_COMMIT, REGS.COMMIT_COMMIT)
    status = await apb.read_ok(REGS.REG_STATUS)
    pending = await apb.read_ok(REGS.REG_IRQ_PENDING)
    assert status == REGS.STATUS_CFG_ERR, f"STATUS {status:#x} after a refused commit"
    assert pending == 0 and int(dut.irq.value) == 0, "interrupt raised while masked"

    # Unmask every other bit, then CFG_ERR
    await apb.write_ok(REGS.REG_IRQ_EN, REGS.STATUS_ALL & ~REGS.STATUS_CFG_ERR)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0, "irq high for a masked status bit"
    await apb.write_ok(REGS.REG_IRQ_EN, REGS.STATUS_CFG_ERR)
    rise_write = int(dut.cycle.value)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 1, "irq low with CFG_ERR set and enabled"
    pending = await apb.read_ok(REGS.REG_IRQ_PENDING)
    assert pending == REGS.STATUS_CFG_ERR, f"IRQ_PENDING {pending:#x}"

    # Write zeros and other bits, which must clear nothing
    await apb.write_ok(REGS.REG_STATUS, 0)
    await apb.write_ok(REGS.REG_STATUS, REGS.STATUS_ALL & ~REGS.STATUS_CFG_ERR)
    status = await apb.read_ok(REGS.REG_STATUS)
    assert status == REGS.STATUS_CFG_ERR and int(dut.irq.value) == 1, f"STATUS {status:#x} after W1C of other bits"

    # Clear CFG_ERR
    await apb.write_ok(REGS.REG_STATUS, REGS.STATUS_CFG_ERR)
    fall_write = int(dut.cycle.value)
    await ClockCycles(dut.clk, 2)
    status = await apb.read_ok(REGS.REG_STATUS)
    pending = await apb.read_ok(REGS.REG_IRQ_PENDING)
    assert status == 0 and pending == 0 and int(dut.irq.value) == 0, "CFG_ERR not cleared by W1C"

    # Raise it again, then mask it
    await apb.write_ok(REGS.REG_COMMIT, REGS.COMMIT_COMMIT)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 1, "irq low after a second refused commit"
    await apb.write_ok(REGS.REG_IRQ_EN, 0)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0, "irq high after IRQ_EN cleared"
    status = await apb.read_ok(REGS.REG_STATUS)
    assert status == REGS.STATUS_CFG_ERR, "masking the interrupt cleared STATUS"

    # Compare the recorded irq edges
    await ClockCycles(dut.clk, 2)
    edges = [(cycle, value) for cycle, name, value in runner.events(run_id) if name == "irq" and cycle > start_cycle]
    values = [value for _, value in edges]
    assert values == [1, 0, 1, 0], f"irq edges {edges}"
    assert rise_write - 4 <= edges[0][0] <= rise_write + 3, f"irq rose at {edges[0][0]}, IRQ_EN written near {rise_write}"
    assert fall_write - 4 <= edges[1][0] <= fall_write + 3, f"irq fell at {edges[1][0]}, W1C near {fall_write}"
    dut._log.info(f"status: irq edges {edges}")
    await check_assertions(dut)


@cocotb.test()
async def reset_clears_registers_and_tables(dut):
    """A reset after traffic returns every register, counter and table to its reset value."""
    apb = await start(dut)
    rng = random.Random(29)
    for address, mask in RW_MASKS.items():
        if address != REGS.REG_CTRL:
            await apb.write_ok(address, rng.getrandbits(32))
    for address in TABLE_WORDS:
        await apb.write_ok(address, rng.getrandbits(32))
    await apb.write_ok(REGS.REG_COMMIT, REGS.COMMIT_COMMIT)
    await apb.write_ok(REGS.REG_IRQ_EN, REGS.STATUS_ALL)
    await reset(dut, cycles=3)
    await compare_all(dut, apb, reset_values(), "after reset")
    await check_assertions(dut)


async def reset_during_access(dut, apb, phase, write):
    """Start an access, pull reset low in its setup or access phase, and check nothing landed."""
    address = REGS.REG_TIMING0 if write else REGS.REG_ID
    await FallingEdge(dut.clk)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = int(write)
    dut.paddr.value = address
    dut.pwdata.value = 0x01020304
    dut.pstrb.value = 0xF if write else 0
    if phase == "access":
        await FallingEdge(dut.clk)
        dut.penable.value = 1
    await Timer(300, unit="ps")
    dut.rst_n.value = 0
    await Timer(10, unit="ps")
    assert int(dut.pready.value) == 0, f"pready high in reset during the {phase} phase"
    await RisingEdge(dut.clk)
    await Timer(10, unit="ps")
    assert int(dut.pready.value) == 0, "pready high at the edge in reset"
    await FallingEdge(dut.clk)
    if phase == "setup":
        dut.penable.value = 1
        await ClockCycles(dut.clk, 1)
    idle_inputs(dut)
    await reset(dut, cycles=2)
    data = await apb.read_ok(address)
    expected = reset_values()[address]
    assert data == expected, (f"{'write' if write else 'read'} cut by reset in the {phase} phase: "
                              f"{address:#05x} reads {data:#010x}, expected {expected:#010x}")


@cocotb.test()
async def reset_in_mid_access(dut):
    """Reset in the setup or access phase of a write or read leaves no trace and pready low."""
    apb = await start(dut)
    for phase in ("setup", "access"):
        for write in (True, False):
            await reset_during_access(dut, apb, phase, write)
            dut._log.info(f"reset in the {phase} phase of a {'write' if write else 'read'}: clean")
    await check_assertions(dut)


@cocotb.test()
async def access_in_first_cycle_after_reset(dut):
    """An access whose setup phase is the first cycle after reset completes normally."""
    idle_inputs(dut)
    apb = None
    for write in (True, False):
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await RisingEdge(dut.clk)
        await Timer(100, unit="ps")

        # Release reset and start the setup phase in the same cycle
        dut.rst_n.value = 1
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = REGS.REG_TIMING1 if write else REGS.REG_ID
        dut.pwdata.value = 0x01230045
        dut.pstrb.value = 0xF if write else 0
        await RisingEdge(dut.clk)
        await Timer(100, unit="ps")
        dut.penable.value = 1
        await FallingEdge(dut.clk)
        ready = int(dut.pready.value)
        error = int(dut.pslverr.value)
        data = int(dut.prdata.value)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        assert ready == 1 and error == 0, f"first access after reset: pready {ready} pslverr {error}"
        if apb is None:
            apb = Apb(dut)
        if write:
            timing1 = await apb.read_ok(REGS.REG_TIMING1)
            assert timing1 == 0x01230045, f"first write after reset lost: TIMING1 {timing1:#010x}"
        else:
            expected = reset_values()[REGS.REG_ID]
            assert data == expected, f"first read after reset: ID {data:#010x}, expected {expected:#010x}"
        dut._log.info(f"first-cycle {'write' if write else 'read'} after reset: completed")
    await check_assertions(dut)
