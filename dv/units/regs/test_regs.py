"""Register file tests written from the register map document."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from ck_model import chest
from ck_model.enable import DRAIN_CYCLES
from regmap import RegisterMap

REGS = RegisterMap()
NUM_ANT = 1
TAP_SETS = REGS.SMOOTH_HALF + 1
SMOOTH_SETS = REGS.SMOOTH_SETS


class Apb:
    """APB4 master driving the harness ports."""

    def __init__(self, dut):
        self.dut = dut

    async def access(self, address, data=0, write=False, strobe=0xF):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = address
        dut.pwdata.value = data
        dut.pstrb.value = strobe if write else 0
        await FallingEdge(dut.clk)
        dut.penable.value = 1
        waits = 0
        while True:
            await Timer(1, unit="ps")
            if int(dut.pready.value):
                break
            await FallingEdge(dut.clk)
            waits += 1
            assert waits < 4, f"no pready for address {address:#x}"
        result = (int(dut.prdata.value), int(dut.pslverr.value), waits)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        return result

    async def read(self, address):
        data, error, _ = await self.access(address)
        return data, error

    async def write(self, address, data, strobe=0xF):
        _, error, _ = await self.access(address, data, True, strobe)
        return error


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = 0
    dut.pwdata.value = 0
    dut.pstrb.value = 0
    dut.events.value = 0
    dut.saturated.value = 0
    dut.result_valid.value = 0
    dut.result_value.value = 0
    dut.draining.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    return Apb(dut)


async def pulse_events(dut, mask, saturated=0):
    await FallingEdge(dut.clk)
    dut.events.value = mask
    dut.saturated.value = saturated
    await FallingEdge(dut.clk)
    dut.events.value = 0
    dut.saturated.value = 0


def valid_pilots():
    bins = [12 * n + 8 for n in range(8)] + [512 - 12 * n - 8 for n in range(8)]
    return bins


async def load_pilots(apb, bins):
    for index, bin_number in enumerate(bins):
        assert await apb.write(REGS.REG_PILOT(index), bin_number | (index % 4) << REGS.PILOT_QPSK_SHIFT) == 0


@cocotb.test()
async def reset_values(dut):
    """Every register reads its documented reset value."""
    apb = await start(dut)
    expected = {
        REGS.REG_ID: (REGS.ID_MAGIC << REGS.ID_MAGIC_SHIFT) | (1 << REGS.ID_VERSION_SHIFT) | NUM_ANT,
        REGS.REG_CTRL: 0,
        REGS.REG_COMMIT: 0,
        REGS.REG_STATE: 0,
        REGS.REG_STATUS: 0,
        REGS.REG_IRQ_EN: 0,
        REGS.REG_IRQ_PENDING: 0,
        REGS.REG_PKT: ((1 << NUM_ANT) - 1) << REGS.PKT_ANT_MASK_SHIFT | 8 << REGS.PKT_NUM_DATA_SHIFT,
        REGS.REG_FFT: 0x155,
        REGS.REG_TIMING0: 56 | 8 << REGS.TIMING0_BACKOFF_SHIFT | 16 << REGS.TIMING0_TOL_SHIFT
        | 64 << REGS.TIMING0_PEAK_SHIFT,
        REGS.REG_TIMING1: (-32 & 0xFFF) | 480 << REGS.TIMING1_LEN_SHIFT,
        REGS.REG_TRACK: 1 << REGS.TRACK_PHASE_GAIN_SHIFT | 3 << REGS.TRACK_FREQ_GAIN_SHIFT
        | 1 << REGS.TRACK_SLOPE_GAIN_SHIFT | 4 << REGS.TRACK_RATE_GAIN_SHIFT | REGS.TRACK_NCO_EN | REGS.TRACK_SLIP_EN,
        REGS.REG_EQ: 45 | 16 << REGS.EQ_WEIGHT_SCALE_SHIFT,
        REGS.REG_SMOOTH: REGS.SMOOTH_EN,
        REGS.REG_SMOOTH_THR: chest.RESET_THRESHOLDS[0] << REGS.SMOOTH_THR1_SHIFT
        | chest.RESET_THRESHOLDS[1] << REGS.SMOOTH_THR2_SHIFT,
        REGS.REG_RES_SMOOTH: 0,
        REGS.REG_DET0: 128 | 32 << REGS.DET0_PLATEAU_HOLD_SHIFT | 20 << REGS.DET0_CONFIRM_FRAC_SHIFT,
        REGS.REG_DET1: 512 | 1152 << REGS.DET1_FALL_TIMEOUT_SHIFT,
        REGS.REG_RES_COARSE: 0,
        REGS.REG_RES_THETA1: 0,
        REGS.REG_RES_SLIPS: 0,
        REGS.REG_CNT_CLEAR: 0,
    }
    reset_taps = chest.reset_taps()
    for half in range(TAP_SETS):
        for tap in range(TAP_SETS):
            expected[REGS.REG_SMOOTH_TAP(half, tap)] = int(reset_taps[0, half, tap]) & REGS.SMOOTH_TAP_MASK
            for smooth_set in range(1, SMOOTH_SETS):
                expected[REGS.REG_SMOOTH_SET_TAP(smooth_set, half, tap)] = \
                    int(reset_taps[smooth_set, half, tap]) & REGS.SMOOTH_TAP_MASK
    for counter in (0, 1, 2, 3, 4, 5, 6, 8, 9, 10, 11):
        expected[REGS.REG_CNT(counter)] = 0
    for address, value in expected.items():
        data, error = await apb.read(address)
        dut._log.info(f"reset value of {address:#05x}: {data:#010x}")
        assert error == 0, f"read of {address:#x} gave pslverr"
        assert data == value, f"{address:#x} reads {data:#x}, expected {value:#x}"
    assert int(dut.enable.value) == 0
    assert int(dut.irq.value) == 0


@cocotb.test()
async def unmapped_and_read_only(dut):
    """Unmapped addresses and writes to read-only registers give pslverr and change nothing."""
    apb = await start(dut)
    unused_tap_words = [REGS.REG_SMOOTH_TAP(h, TAP_SETS) for h in (0, 8)] + [REGS.REG_SMOOTH_TAP(8, 15) + 4]
    old_tap_words = [0x040, 0x060, 0x0A0]
    past_set_taps = [REGS.REG_SMOOTH_SET_TAP(SMOOTH_SETS - 1, TAP_SETS - 1, TAP_SETS - 1) + 4, 0x7FC, 0xBFC]
    for address in [0x01C, 0x040, 0x0A4, 0x0C8, 0x124, 0x15C, 0x170, 0x17C, 0x420, 0x680, 0x740, 0xFFC,
                    0x022, 0x182, 0x802] + unused_tap_words + old_tap_words + past_set_taps:
        data, error = await apb.read(address)
        assert error == 1 and data == 0, f"read of unmapped {address:#x}"
        assert await apb.write(address, 0xFFFFFFFF) == 1, f"write of unmapped {address:#x}"
    before, _ = await apb.read(REGS.REG_ID)
    for address in (REGS.REG_ID, REGS.REG_STATE, REGS.REG_IRQ_PENDING, REGS.REG_RES_COARSE,
                    REGS.REG_RES_FAIL, REGS.REG_RES_SMOOTH, REGS.REG_CNT(0), REGS.REG_CNT(REGS.CNT_SAT(0))):
        assert await apb.write(address, 0x12345678) == 1, f"write of read-only {address:#x} accepted"
    after, _ = await apb.read(REGS.REG_ID)
    assert before == after


@cocotb.test()
async def byte_strobes(dut):
    """Only the bytes named by pstrb change."""
    apb = await start(dut)
    before, _ = await apb.read(REGS.REG_TIMING0)
    assert await apb.write(REGS.REG_TIMING0, 0xA5A5A5A5, strobe=0b0100) == 0
    after, _ = await apb.read(REGS.REG_TIMING0)
    assert after == (before & ~0x00FF0000) | (0xA5A5A5A5 & 0x007F0000), f"{after:#x}"
    assert await apb.write(REGS.REG_DET0, 0x00000011, strobe=0b0001) == 0
    data, _ = await apb.read(REGS.REG_DET0)
    assert data == 0x11 | 32 << 8 | 20 << 16


@cocotb.test()
async def tables_and_enable(dut):
    """Tables load while disabled, refuse writes while enabled, and the pilot check gates enable."""
    apb = await start(dut)
    assert await apb.write(REGS.REG_SHORT_COEF(0), 0x0000000B) == 0
    assert await apb.write(REGS.REG_LONG_COEF(REGS.LONG_COEF_WORDS - 1), 0x70000000) == 0
    assert await apb.write(REGS.REG_LONG_QPSK(REGS.LONG_QPSK_WORDS - 1), 0x80000000) == 0
    await ClockCycles(dut.clk, 2)
    assert int(dut.short_code0.value) == 0xB
    assert int(dut.long_code511.value) == 0x7
    assert int(dut.qpsk_code511.value) == 0x2

    # Refuse enable with a pilot on DC
    bins = valid_pilots()
    bins[3] = 0
    await load_pilots(apb, bins)
    assert await apb.write(REGS.REG_CTRL, REGS.CTRL_ENABLE) == 0
    data, _ = await apb.read(REGS.REG_CTRL)
    status, _ = await apb.read(REGS.REG_STATUS)
    assert data == 0 and status & REGS.STATUS_CFG_ERR, "enable accepted with a pilot on DC"
    assert await apb.write(REGS.REG_STATUS, REGS.STATUS_CFG_ERR) == 0

    # Refuse two pilots on one bin, and one outside the used band
    for bad in ((5, valid_pilots()[4]), (6, 201), (7, 311)):
        bins = valid_pilots()
        bins[bad[0]] = bad[1]
        await load_pilots(apb, bins)
        assert await apb.write(REGS.REG_CTRL, REGS.CTRL_ENABLE) == 0
        data, _ = await apb.read(REGS.REG_CTRL)
        assert data == 0, f"enable accepted with pilot bins {bins}"

    # Accept a valid table
    bins = valid_pilots()
    await load_pilots(apb, bins)
    assert await apb.write(REGS.REG_CTRL, REGS.CTRL_ENABLE) == 0
    data, _ = await apb.read(REGS.REG_CTRL)
    assert data == 1
    assert int(dut.enable.value) == 1
    mask = int(dut.pilot_mask.value)
    assert mask == sum(1 << b for b in bins), "pilot mask does not match the table"

    # Refuse table writes while enabled
    for address in (REGS.REG_SHORT_COEF(0), REGS.REG_LONG_COEF(5), REGS.REG_LONG_QPSK(1), REGS.REG_PILOT(2)):
        before, _ = await apb.read(address)
        assert await apb.write(address, before ^ 0x3) == 1, f"table write at {address:#x} accepted while enabled"
        after, error = await apb.read(address)
        assert error == 0 and after == before

    # Disable and write again
    assert await apb.write(REGS.REG_CTRL, 0) == 0
    assert await apb.write(REGS.REG_PILOT(2), bins[2]) == 0


class CycleCount:
    """Rising clock edges since the count started."""

    def __init__(self, dut):
        self.now = 0
        cocotb.start_soon(self._count(dut.clk))

    async def _count(self, clk):
        while True:
            await RisingEdge(clk)
            self.now += 1


async def write_in_cycle(dut, apb, cycles, cycle, address, data):
    """Write with the access phase in the given cycle and return pslverr."""
    # Start three edges early, because Apb.access takes two falling edges to its access phase
    while cycles.now < cycle - 3:
        await FallingEdge(dut.clk)
    assert cycles.now == cycle - 3, f"cycle {cycle} is too close to place a write in"
    error = await apb.write(address, data)
    assert cycles.now == cycle, f"access phase in cycle {cycles.now}, expected {cycle}"
    return error


async def drain(dut, cycles, disable):
    """Hold draining high in cycles w + 1 to w + 1024, w being the access phase that cleared ENABLE."""
    dut.draining.value = 1
    while cycles.now < disable + DRAIN_CYCLES:
        await FallingEdge(dut.clk)
    dut.draining.value = 0


async def enable_and_disable(dut, apb, cycles):
    """Set and clear ENABLE, then drain as the receiver does, and return w and the drain."""
    assert await apb.write(REGS.REG_CTRL, REGS.CTRL_ENABLE) == 0
    assert int(dut.enable.value) == 1, "ENABLE refused"
    assert await apb.write(REGS.REG_CTRL, 0) == 0
    assert int(dut.enable.value) == 0, "ENABLE still set"
    disable = cycles.now
    return disable, cocotb.start_soon(drain(dut, cycles, disable))


DRAIN_PILOT = 2

# One word of each table, its value before the drain and the value written in and after it
DRAIN_WORDS = (
    ("SHORT_COEF", REGS.REG_SHORT_COEF(0), 0x5A5A5A5A, 0xA5A5A5A5),
    ("LONG_COEF", REGS.REG_LONG_COEF(REGS.LONG_COEF_WORDS - 1), 0x12345678, 0xEDCBA987),
    ("LONG_QPSK", REGS.REG_LONG_QPSK(REGS.LONG_QPSK_WORDS - 1), 0x0F0F0F0F, 0xF0F0F0F0),
    ("PILOT", REGS.REG_PILOT(DRAIN_PILOT), 32 | 2 << REGS.PILOT_QPSK_SHIFT, 33 | 1 << REGS.PILOT_QPSK_SHIFT),
)


def table_port_expected(name, word):
    """What the harness ports show of a table holding this word."""
    if name == "SHORT_COEF":
        return word & 0xF
    if name == "LONG_COEF":
        return word >> 28
    if name == "LONG_QPSK":
        return word >> 30
    bins = valid_pilots()
    bins[DRAIN_PILOT] = word & 0x1FF
    return sum(1 << b for b in bins)


def table_port(dut, name):
    ports = {"SHORT_COEF": dut.short_code0, "LONG_COEF": dut.long_code511, "LONG_QPSK": dut.qpsk_code511,
             "PILOT": dut.pilot_mask}
    return int(ports[name].value)


async def expect_table_word(dut, apb, name, address, word):
    data, error = await apb.read(address)
    assert error == 0, f"read of {name} gave pslverr"
    assert data == word, f"{name} reads {data:#x}, expected {word:#x}"
    assert table_port(dut, name) == table_port_expected(name, word), f"{name} port differs from {word:#x}"


@cocotb.test()
async def tables_locked_while_draining(dut):
    """Table writes are refused through the drain after a disable and accepted from the cycle after it."""
    apb = await start(dut)
    cycles = CycleCount(dut)

    # Load one word of each table and a valid pilot table while idle
    await load_pilots(apb, valid_pilots())
    for name, address, before, _ in DRAIN_WORDS:
        assert await apb.write(address, before) == 0, f"{name} write refused while idle"
        await expect_table_word(dut, apb, name, address, before)

    for name, address, before, after in DRAIN_WORDS:
        # Refuse a write early in the drain and one in its last cycle
        disable, drained = await enable_and_disable(dut, apb, cycles)
        assert await apb.write(address, after) == 1, f"{name} write accepted in cycle w + {cycles.now - disable}"
        await expect_table_word(dut, apb, name, address, before)
        last = disable + DRAIN_CYCLES
        assert await write_in_cycle(dut, apb, cycles, last, address, after) == 1, \
            f"{name} write accepted in cycle w + {DRAIN_CYCLES}"
        await drained
        await expect_table_word(dut, apb, name, address, before)
        dut._log.info(f"{name}: refused in cycles w + 3 and w + {DRAIN_CYCLES}, word unchanged")

        # Accept a write in the first cycle after the drain
        disable, drained = await enable_and_disable(dut, apb, cycles)
        error = await write_in_cycle(dut, apb, cycles, disable + DRAIN_CYCLES + 1, address, after)
        assert error == 0, f"{name} write refused in cycle w + {DRAIN_CYCLES + 1}"
        await drained
        await expect_table_word(dut, apb, name, address, after)
        dut._log.info(f"{name}: accepted in cycle w + {DRAIN_CYCLES + 1}")

    # Set a sticky bit and a counter to clear in the drain
    assert await apb.write(REGS.REG_IRQ_EN, 0) == 0
    await pulse_events(dut, 0b1)
    status, _ = await apb.read(REGS.REG_STATUS)
    assert status == REGS.STATUS_DETECT, f"STATUS reads {status:#x}"

    # Accept settings, W1C, counter and control writes while draining
    disable, drained = await enable_and_disable(dut, apb, cycles)
    packet = REGS.PKT_CP_LONG | 1 << REGS.PKT_ANT_MASK_SHIFT | 12 << REGS.PKT_NUM_DATA_SHIFT
    timing0 = 32 | 64 << REGS.TIMING0_BACKOFF_SHIFT | 8 << REGS.TIMING0_TOL_SHIFT
    writes = (
        (REGS.REG_PKT, packet),
        (REGS.REG_TIMING0, timing0),
        (REGS.REG_SMOOTH_TAP(2, 1), 0x123),
        (REGS.REG_DET0, 0x11 | 32 << REGS.DET0_PLATEAU_HOLD_SHIFT | 20 << REGS.DET0_CONFIRM_FRAC_SHIFT),
        (REGS.REG_IRQ_EN, REGS.STATUS_SYNC_FAIL),
    )
    for address, value in writes:
        assert await apb.write(address, value) == 0, f"write of {address:#x} refused while draining"
        data, _ = await apb.read(address)
        assert data == value, f"{address:#x} reads {data:#x} after a write while draining"
    assert await apb.write(REGS.REG_COMMIT, REGS.COMMIT_COMMIT) == 0, "COMMIT refused while draining"
    status, _ = await apb.read(REGS.REG_STATUS)
    assert not status & REGS.STATUS_CFG_ERR, "valid set refused while draining"
    assert int(dut.cp_long.value) == 1 and int(dut.num_data.value) == 12, "commit while draining not taken"
    assert int(dut.nc.value) == 32 and int(dut.backoff.value) == 64
    assert int(dut.plateau_frac.value) == 0x11, "live detector setting not taken while draining"
    assert await apb.write(REGS.REG_STATUS, REGS.STATUS_DETECT) == 0, "W1C of STATUS refused while draining"
    status, _ = await apb.read(REGS.REG_STATUS)
    assert status == 0, f"STATUS reads {status:#x} after its W1C while draining"
    data, _ = await apb.read(REGS.REG_CNT(REGS.CNT_DETECT))
    assert data == 1, f"detect counter reads {data}"
    assert await apb.write(REGS.REG_CNT_CLEAR, 1 << REGS.CNT_DETECT) == 0, "CNT_CLEAR refused while draining"
    data, _ = await apb.read(REGS.REG_CNT(REGS.CNT_DETECT))
    assert data == 0, f"detect counter reads {data} after its clear while draining"
    assert await apb.write(REGS.REG_CTRL, 0) == 0, "CTRL write refused while draining"
    assert await apb.write(REGS.REG_CTRL, REGS.CTRL_ENABLE) == 0, "ENABLE refused while draining"
    data, _ = await apb.read(REGS.REG_CTRL)
    assert data == 1 and int(dut.enable.value) == 1, "ENABLE not set by a write while draining"
    assert int(dut.draining.value) == 1 and cycles.now < disable + DRAIN_CYCLES, "writes ran past the drain"
    dut._log.info(f"settings, COMMIT, W1C, CNT_CLEAR and CTRL accepted by cycle w + {cycles.now - disable}")

    # Refuse a table write once the drain ends with ENABLE set again
    await drained
    name, address, _, after = DRAIN_WORDS[0]
    assert await apb.write(address, after ^ 0xFFFFFFFF) == 1, "table write accepted with ENABLE set"
    await expect_table_word(dut, apb, name, address, after)


@cocotb.test()
async def commit_check(dut):
    """A commit takes a valid staged set whole and refuses an invalid one."""
    apb = await start(dut)
    packet = REGS.PKT_CP_LONG | 1 << REGS.PKT_ANT_MASK_SHIFT | 20 << REGS.PKT_NUM_DATA_SHIFT
    assert await apb.write(REGS.REG_PKT, packet) == 0
    timing0 = 48 | 64 << REGS.TIMING0_BACKOFF_SHIFT | 8 << REGS.TIMING0_TOL_SHIFT | 64 << REGS.TIMING0_PEAK_SHIFT
    assert await apb.write(REGS.REG_TIMING0, timing0) == 0
    assert int(dut.cp_long.value) == 0, "staged value reached the committed set without a commit"
    assert await apb.write(REGS.REG_COMMIT, REGS.COMMIT_COMMIT) == 0
    await ClockCycles(dut.clk, 1)
    assert int(dut.cp_long.value) == 1 and int(dut.num_data.value) == 20
    assert int(dut.nc.value) == 48 and int(dut.backoff.value) == 64

    # Change CP alone: NC + BACKOFF = 112 exceeds 65, the set is refused
    assert await apb.write(REGS.REG_PKT, packet & ~REGS.PKT_CP_LONG) == 0
    assert await apb.write(REGS.REG_COMMIT, REGS.COMMIT_COMMIT) == 0
    status, _ = await apb.read(REGS.REG_STATUS)
    assert status & REGS.STATUS_CFG_ERR
    assert int(dut.cp_long.value) == 1 and int(dut.backoff.value) == 64, "refused set changed the committed one"
    assert await apb.write(REGS.REG_STATUS, REGS.STATUS_CFG_ERR) == 0

    # Each broken rule alone is refused
    good = {
        REGS.REG_PKT: 1 << REGS.PKT_ANT_MASK_SHIFT | 4 << REGS.PKT_NUM_DATA_SHIFT,
        REGS.REG_TIMING0: 32 | 16 << REGS.TIMING0_BACKOFF_SHIFT | 16 << REGS.TIMING0_TOL_SHIFT,
        REGS.REG_TIMING1: (-32 & 0xFFF) | 256 << REGS.TIMING1_LEN_SHIFT,
    }
    broken = [
        (REGS.REG_PKT, 1 << REGS.PKT_ANT_MASK_SHIFT),
        (REGS.REG_PKT, 4 << REGS.PKT_NUM_DATA_SHIFT),
        (REGS.REG_PKT, 2 << REGS.PKT_ANT_MASK_SHIFT | 4 << REGS.PKT_NUM_DATA_SHIFT),
        (REGS.REG_TIMING0, 0 | 1 << REGS.TIMING0_BACKOFF_SHIFT),
        (REGS.REG_TIMING0, 65 | 0 << REGS.TIMING0_BACKOFF_SHIFT),
        (REGS.REG_TIMING0, 32 | 16 << REGS.TIMING0_BACKOFF_SHIFT | 65 << REGS.TIMING0_TOL_SHIFT),
        (REGS.REG_TIMING0, 32 | 34 << REGS.TIMING0_BACKOFF_SHIFT),
        (REGS.REG_TIMING1, (-32 & 0xFFF) | 513 << REGS.TIMING1_LEN_SHIFT),
        (REGS.REG_TIMING1, (-32 & 0xFFF)),
        (REGS.REG_TIMING1, (-257 & 0xFFF) | 100 << REGS.TIMING1_LEN_SHIFT),
        (REGS.REG_TIMING1, 256 | 100 << REGS.TIMING1_LEN_SHIFT),
    ]
    for address, value in good.items():
        assert await apb.write(address, value) == 0
    assert await apb.write(REGS.REG_COMMIT, REGS.COMMIT_COMMIT) == 0
    await ClockCycles(dut.clk, 1)
    assert int(dut.num_data.value) == 4 and int(dut.cp_long.value) == 0
    for address, value in broken:
        assert await apb.write(address, value) == 0
        assert await apb.write(REGS.REG_COMMIT, REGS.COMMIT_COMMIT) == 0
        status, _ = await apb.read(REGS.REG_STATUS)
        assert status & REGS.STATUS_CFG_ERR, f"staged {address:#x} = {value:#x} was accepted"
        assert int(dut.num_data.value) == 4 and int(dut.nc.value) == 32
        assert await apb.write(REGS.REG_STATUS, REGS.STATUS_CFG_ERR) == 0
        assert await apb.write(address, good[address]) == 0

    # The bound of the search length is inclusive
    assert await apb.write(REGS.REG_TIMING1, (-32 & 0xFFF) | 512 << REGS.TIMING1_LEN_SHIFT) == 0
    assert await apb.write(REGS.REG_COMMIT, REGS.COMMIT_COMMIT) == 0
    status, _ = await apb.read(REGS.REG_STATUS)
    assert status & REGS.STATUS_CFG_ERR == 0


@cocotb.test()
async def commit_check_alignment_margin(dut):
    """SEARCH_LEN + BACKOFF + TOL at P is accepted and one more is refused, at both CP values."""
    apb = await start(dut)
    cases = []
    for cp_long, period in ((0, 576), (1, 640)):
        for nc, backoff, tol in ((1, 64 << cp_long, 0), (8, 40, 20), (2, 50, 30)):
            longest = period - backoff - tol
            assert longest <= period - nc - 2 * tol, "case breaks the search length rule"
            cases.append((cp_long, nc, backoff, tol, longest, True))
            cases.append((cp_long, nc, backoff, tol, longest + 1, False))
    for cp_long, nc, backoff, tol, length, accepted in cases:
        name = f"CP {64 << cp_long}, Nc {nc}, back-off {backoff}, tol {tol}, search length {length}"
        staged = {
            REGS.REG_PKT: cp_long | 1 << REGS.PKT_ANT_MASK_SHIFT | 4 << REGS.PKT_NUM_DATA_SHIFT,
            REGS.REG_TIMING0: nc | backoff << REGS.TIMING0_BACKOFF_SHIFT | tol << REGS.TIMING0_TOL_SHIFT,
            REGS.REG_TIMING1: (-32 & 0xFFF) | length << REGS.TIMING1_LEN_SHIFT,
        }
        for address, value in staged.items():
            assert await apb.write(address, value) == 0
        assert await apb.write(REGS.REG_COMMIT, REGS.COMMIT_COMMIT) == 0
        status, _ = await apb.read(REGS.REG_STATUS)
        refused = bool(status & REGS.STATUS_CFG_ERR)
        assert refused != accepted, f"{name}: {'refused' if refused else 'accepted'}"
        if accepted:
            await ClockCycles(dut.clk, 1)
            assert int(dut.search_len.value) == length, f"{name}: committed search length differs"
        assert await apb.write(REGS.REG_STATUS, REGS.STATUS_CFG_ERR) == 0
        dut._log.info(f"commit check: {name} {'accepted' if accepted else 'refused'}")


@cocotb.test()
async def status_counters_irq(dut):
    """Sticky status, write-one-to-clear, counters and the interrupt."""
    apb = await start(dut)
    await pulse_events(dut, 0b1_0000_0101, saturated=0b1)
    status, _ = await apb.read(REGS.REG_STATUS)
    assert status == REGS.STATUS_DETECT | REGS.STATUS_SYNC_FAIL
    assert int(dut.irq.value) == 0
    assert await apb.write(REGS.REG_IRQ_EN, REGS.STATUS_SYNC_FAIL) == 0
    await ClockCycles(dut.clk, 1)
    assert int(dut.irq.value) == 1
    pending, _ = await apb.read(REGS.REG_IRQ_PENDING)
    assert pending == REGS.STATUS_SYNC_FAIL
    assert await apb.write(REGS.REG_STATUS, REGS.STATUS_SYNC_FAIL) == 0
    await ClockCycles(dut.clk, 1)
    assert int(dut.irq.value) == 0
    status, _ = await apb.read(REGS.REG_STATUS)
    assert status == REGS.STATUS_DETECT

    counts = {REGS.CNT_DETECT: 1, REGS.CNT_SYNC_FAIL: 1, REGS.CNT_SAT(0): 1}
    for _ in range(5):
        await pulse_events(dut, 0b0_0001_0010)
    counts[REGS.CNT_FALSE_TRIG] = 5
    counts[REGS.CNT_DROP] = 5
    for counter in (0, 1, 2, 3, 4, 5, 8):
        data, _ = await apb.read(REGS.REG_CNT(counter))
        assert data == counts.get(counter, 0), f"counter {counter} reads {data}"

    # Clear through one byte lane only: the other lane's counters keep counting
    assert await apb.write(REGS.REG_CNT_CLEAR, 0xFFFFFFFF, strobe=0b0010) == 0
    data, _ = await apb.read(REGS.REG_CNT(REGS.CNT_SAT(0)))
    assert data == 0, "saturation counter not cleared through its byte lane"
    data, _ = await apb.read(REGS.REG_CNT(REGS.CNT_DROP))
    assert data == 5, "a counter outside the written byte lane was cleared"
    counts[REGS.CNT_SAT(0)] = 0

    # Clear and count in the same cycle: the counter reads 1, and the sticky bit stays set
    dut.events.value = 0
    apb_task = cocotb.start_soon(apb.access(REGS.REG_CNT_CLEAR, 1 << REGS.CNT_FALSE_TRIG, True))
    await RisingEdge(dut.penable)
    dut.events.value = 0b0_0000_0010
    await FallingEdge(dut.clk)
    dut.events.value = 0
    await apb_task
    data, _ = await apb.read(REGS.REG_CNT(REGS.CNT_FALSE_TRIG))
    assert data == 1, f"clear with a simultaneous event gave {data}"

    apb_task = cocotb.start_soon(apb.access(REGS.REG_STATUS, REGS.STATUS_FALSE_TRIG, True))
    await RisingEdge(dut.penable)
    dut.events.value = 0b0_0000_0010
    await FallingEdge(dut.clk)
    dut.events.value = 0
    await apb_task
    status, _ = await apb.read(REGS.REG_STATUS)
    assert status & REGS.STATUS_FALSE_TRIG, "clear won against a simultaneous event"


@cocotb.test()
async def align_overrun_status_and_counter(dut):
    """The alignment overrun sets its sticky bit, raises the interrupt when enabled and counts in counter 6."""
    apb = await start(dut)
    for _ in range(3):
        await pulse_events(dut, 1 << 9)
    status, _ = await apb.read(REGS.REG_STATUS)
    assert status == REGS.STATUS_ALIGN_OVERRUN, f"STATUS reads {status:#x}"
    data, _ = await apb.read(REGS.REG_CNT(REGS.CNT_ALIGN_OVERRUN))
    assert data == 3, f"counter 6 reads {data}"
    for counter in (0, 1, 2, 3, 4, 5, 8):
        data, _ = await apb.read(REGS.REG_CNT(counter))
        assert data == 0, f"counter {counter} counted an alignment overrun"
    assert int(dut.irq.value) == 0
    assert await apb.write(REGS.REG_IRQ_EN, REGS.STATUS_ALIGN_OVERRUN) == 0
    await ClockCycles(dut.clk, 1)
    assert int(dut.irq.value) == 1, "irq low with the overrun bit enabled"
    pending, _ = await apb.read(REGS.REG_IRQ_PENDING)
    assert pending == REGS.STATUS_ALIGN_OVERRUN
    assert await apb.write(REGS.REG_STATUS, REGS.STATUS_ALIGN_OVERRUN) == 0
    await ClockCycles(dut.clk, 1)
    assert int(dut.irq.value) == 0, "irq high after the overrun bit was cleared"

    # Clear the counter in the cycle of an event: it reads 1
    apb_task = cocotb.start_soon(apb.access(REGS.REG_CNT_CLEAR, 1 << REGS.CNT_ALIGN_OVERRUN, True))
    await RisingEdge(dut.penable)
    dut.events.value = 1 << 9
    await FallingEdge(dut.clk)
    dut.events.value = 0
    await apb_task
    data, _ = await apb.read(REGS.REG_CNT(REGS.CNT_ALIGN_OVERRUN))
    assert data == 1, f"clear with a simultaneous overrun gave {data}"
    dut._log.info("alignment overrun: sticky bit, interrupt and counter 6 as documented")


@cocotb.test()
async def results_latch(dut):
    """Per-packet results hold the value of their last strobe."""
    apb = await start(dut)
    await FallingEdge(dut.clk)
    dut.result_valid.value = 1
    dut.result_value.value = 0x1234
    dut.events.value = 1 << 8
    await FallingEdge(dut.clk)
    dut.result_valid.value = 0
    dut.events.value = 0
    dut.result_value.value = 0x5555
    # The testbench reports bits 5:4 of the value as the smoothing set
    for address, value in ((REGS.REG_RES_COARSE, 0x1234), (REGS.REG_RES_THETA1, 0x1234),
                           (REGS.REG_RES_THETA2, 0x1235), (REGS.REG_RES_ESTIMATE, 0x1236),
                           (REGS.REG_RES_FAIL, 0), (REGS.REG_RES_SMOOTH, (0x1234 >> 4) & REGS.RES_SMOOTH_SET_MASK)):
        data, _ = await apb.read(address)
        assert data == value, f"{address:#x} reads {data:#x}"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset during an access returns every register to reset, and an access right after reset works."""
    apb = await start(dut)
    assert await apb.write(REGS.REG_IRQ_EN, 0x1FF) == 0
    await pulse_events(dut, 0b1)
    task = cocotb.start_soon(apb.access(REGS.REG_TRACK, 0x3FFFF, True))
    await RisingEdge(dut.psel)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await Timer(1, unit="ps")
    assert int(dut.pready.value) == 0, "pready high in reset"
    assert int(dut.irq.value) == 0, "irq high in reset"
    await ClockCycles(dut.clk, 3)
    task.cancel()
    await FallingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.rst_n.value = 1

    # First access starts in the first cycle after reset
    data, error, waits = await apb.access(REGS.REG_IRQ_EN)
    assert error == 0 and data == 0 and waits == 0
    data, _ = await apb.read(REGS.REG_TRACK)
    assert data == 0x34131
    status, _ = await apb.read(REGS.REG_STATUS)
    assert status == 0


@cocotb.test()
async def random_readback(dut):
    """Random writes to staged registers read back with their field masks."""
    apb = await start(dut)
    rng = random.Random(20261220)
    masks = {
        REGS.REG_PKT: REGS.PKT_CP_LONG | REGS.PKT_ANT_MASK_MASK | REGS.PKT_NUM_DATA_MASK,
        REGS.REG_FFT: REGS.FFT_SHIFT_MASK,
        REGS.REG_TIMING0: 0xFF7FFF7F,
        REGS.REG_TIMING1: REGS.TIMING1_OFFSET_MASK | REGS.TIMING1_LEN_MASK,
        REGS.REG_TRACK: 0x3FFFF,
        REGS.REG_EQ: 0xFFFF,
        REGS.REG_SMOOTH: 1,
        REGS.REG_DET0: 0xFFFFFF,
        REGS.REG_DET1: REGS.DET1_ACC_LEN_MASK | REGS.DET1_FALL_TIMEOUT_MASK,
        REGS.REG_SMOOTH_TAP(2, 1): REGS.SMOOTH_TAP_MASK,
        REGS.REG_SMOOTH_TAP(2, 7): REGS.SMOOTH_TAP_MASK,
        REGS.REG_SMOOTH_THR: REGS.SMOOTH_THR1_MASK | REGS.SMOOTH_THR2_MASK,
        REGS.REG_SMOOTH_SET_TAP(2, 5, 7): REGS.SMOOTH_TAP_MASK,
        REGS.REG_IRQ_EN: REGS.STATUS_ALL,
    }
    for _ in range(60):
        address = rng.choice(list(masks))
        value = rng.getrandbits(32)
        assert await apb.write(address, value) == 0
        data, _ = await apb.read(address)
        assert data == value & masks[address], f"{address:#x}: wrote {value:#x}, read {data:#x}"


SET_BITS = TAP_SETS * TAP_SETS * 12


def committed_taps(dut):
    """Tap j of window h of every set in the committed settings, as signed integers."""
    value = int(dut.chest_par.value)
    taps = [[[0] * TAP_SETS for _ in range(TAP_SETS)] for _ in range(SMOOTH_SETS)]
    for s in range(SMOOTH_SETS):
        for h in range(TAP_SETS):
            for j in range(TAP_SETS):
                bits = (value >> (s * SET_BITS + (h * TAP_SETS + j) * 12)) & 0xFFF
                taps[s][h][j] = bits - 4096 if bits & 0x800 else bits
    return taps


def committed_thresholds(dut):
    value = int(dut.chest_par.value) >> (SMOOTH_SETS * SET_BITS)
    return [(value >> (16 * i)) & 0xFFFF for i in range(SMOOTH_SETS - 1)]


@cocotb.test()
async def smoothing_tap_map(dut):
    """Every tap word of every set lands in its own set, window and tap, and the thresholds in theirs."""
    apb = await start(dut)
    rng = random.Random(8)
    written = [[[0] * TAP_SETS for _ in range(TAP_SETS)] for _ in range(SMOOTH_SETS)]
    for s in range(SMOOTH_SETS):
        for h in range(TAP_SETS):
            for j in range(TAP_SETS):
                value = rng.randrange(-2048, 2048)
                error = await apb.write(REGS.tap_address(s, h, j), value & 0xFFFFFFFF)
                assert error == 0, f"set {s} tap {h},{j} write gave pslverr"
                written[s][h][j] = value
        dut._log.info(f"set {s}: {TAP_SETS * TAP_SETS} tap words written")
    for s in range(SMOOTH_SETS):
        for h in range(TAP_SETS):
            for j in range(TAP_SETS):
                data, error = await apb.read(REGS.tap_address(s, h, j))
                assert error == 0
                assert data == written[s][h][j] & REGS.SMOOTH_TAP_MASK, f"set {s} tap {h},{j} reads {data:#x}"
    dut._log.info("every tap word of every set reads back")
    thresholds = [0x1357, 0xFEDC]
    assert await apb.write(REGS.REG_SMOOTH_THR, thresholds[0] << REGS.SMOOTH_THR1_SHIFT
                           | thresholds[1] << REGS.SMOOTH_THR2_SHIFT) == 0

    # Commit and compare the settings the estimator receives
    assert committed_taps(dut) == [[[int(v) for v in row] for row in window] for window in chest.reset_taps()]
    assert committed_thresholds(dut) == list(chest.RESET_THRESHOLDS)
    assert await apb.write(REGS.REG_COMMIT, REGS.COMMIT_COMMIT) == 0
    await ClockCycles(dut.clk, 1)
    status, _ = await apb.read(REGS.REG_STATUS)
    assert not status & REGS.STATUS_CFG_ERR
    assert committed_taps(dut) == written, "committed taps differ from the words written"
    assert committed_thresholds(dut) == thresholds, "committed thresholds differ from the word written"
    dut._log.info("committed tap sets and thresholds match the words written")
