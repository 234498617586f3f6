"""Pilot tracker tests.

A Python plant plays the derotator, the framer and the channel: it makes the
pilots of every data symbol from a true phase and timing drift, applies the
tracker's NCO corrections and window slips some symbols later and numbers
the versions in the tags. Every tracker output is checked against the
reference model, and the filtered phase and slope against the true ones.
"""

import cmath
import math
import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from ck_model import pilot_track
from ck_model.fixed import round_shift, saturate, wrap

NUM_ANT = int(os.environ.get("CK_TRACK_NUM_ANT", "4"))
SEED = 20261220
KIND_DATA = 2
USED_HALF = 200
CORR_DELAY = 4
SLIP_DELAY = 2
LANDING_WINDOWS = 6
CHEST_LANDING = 5
SYMBOL_GAP = 90
RESULT_LATENCY = 55
CORR_AFTER_TRK = 4
BACK_TO_BACK_GAP = 18
DEFAULT_GAINS = (1, 3, 1, 4)


def log(message):
    print(f"pilot_track: {message}", flush=True)


def wrap_turns(value):
    return (value + 0.5) % 1.0 - 0.5


def signed_bin(value):
    return int(pilot_track.signed_bins([value])[0])


def new_tracker(bins, gains=DEFAULT_GAINS, nco_en=0, slip_en=0, cp_long=0, ant_mask=0xF):
    settings = pilot_track.TrackSettings(*gains, nco_en=nco_en, slip_en=slip_en, cp_long=cp_long, ant_mask=ant_mask)
    return pilot_track.Tracker(settings=settings, norm=pilot_track.normalizer(bins), pilot_bins=np.asarray(bins))


def pilot_angles(values, estimates, qpsk, ant_mask):
    """Measured angle of every pilot from (re, im) per pilot and antenna."""
    y = np.asarray(values).transpose(1, 0, 2)
    h = np.asarray(estimates).transpose(1, 0, 2)
    angles = pilot_track.pilot_angles(y[..., 0], y[..., 1], h[..., 0], h[..., 1], np.asarray(qpsk), ant_mask)
    return [int(angle) for angle in angles]


def track_symbol(model, theta, tag, chest_delta=None):
    """Step the model over one data symbol, starting the packet at index 0."""
    if tag["index"] == 0:
        model.start(chest_delta)
    return model.step(tag["index"], theta, tag["nco_ver"], tag["slip"])


def tag_bits(pkt, index, last, slip, nco_ver):
    return (pkt << 18) | (KIND_DATA << 16) | (index << 6) | (last << 5) | (slip << 4) | nco_ver


def track_bits(gains, nco_en, slip_en):
    gp, gf, gs, gr = gains
    return (gp << 14) | (gf << 10) | (gs << 6) | (gr << 2) | (nco_en << 1) | slip_en


def pack16(re, im):
    return (re & 0xFFFF) | ((im & 0xFFFF) << 16)


class Monitor:
    """Collects the tracker's strobes with their cycle numbers."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.trk = []
        self.corr = []
        self.slip = []
        self.pil = []

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            dut = self.dut
            if int(dut.pil_valid.value):
                self.pil.append(self.cycle)
            if int(dut.trk_valid.value):
                slope = int(dut.trk_slope.value)
                slope = slope - 65536 if slope >= 32768 else slope
                self.trk.append((self.cycle, int(dut.trk_tag_flat.value), int(dut.trk_phase.value), slope))
            if int(dut.corr_valid.value):
                delta = int(dut.corr_delta.value)
                delta = delta - (1 << 32) if delta >> 31 else delta
                self.corr.append((self.cycle, int(dut.corr_pkt.value), delta))
            if int(dut.slip_valid.value):
                self.slip.append((self.cycle, int(dut.slip_pkt.value), int(dut.slip_late.value)))


class Plant:
    """True channel of one packet and the corrections the receiver applied."""

    def __init__(self, rng, phase0, freq, chest_delta, chest_start, timing0, drift, cp_long,
                 corr_delay=CORR_DELAY, slip_delay=SLIP_DELAY):
        self.rng = rng
        self.corr_delay = corr_delay
        self.slip_delay = slip_delay
        self.phase0 = phase0
        self.freq = freq
        self.period = 640 if cp_long else 576
        self.corrections = [(chest_delta, chest_start)]
        self.timing0 = timing0
        self.drift = drift
        self.slips = []

    def nco_version(self, m):
        return sum(1 for _, start in self.corrections if start <= m) % 16

    def slip_flag(self, m):
        return int(any(start == m for _, start in self.slips))

    def phase(self, m):
        value = self.phase0 + self.freq * (m + 1.5)
        for delta, start in self.corrections:
            if start <= m:
                value -= delta / 2**32 * ((m - start) * self.period + 255.5)
        return value

    def timing(self, m):
        value = self.timing0 + self.drift * m
        for late, start in self.slips:
            if start <= m:
                value += 1 if late else -1
        return value


async def drive_idle(dut):
    dut.pil_valid.value = 0
    dut.pilh_valid.value = 0
    dut.chest_corr_valid.value = 0


async def setup(dut, rng, ant_mask=0xF, cp_long=0, gains=DEFAULT_GAINS, nco_en=0, slip_en=0):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    monitor = Monitor(dut)
    cocotb.start_soon(monitor.run())
    candidates = [k for k in range(-USED_HALF, USED_HALF + 1) if k != 0]
    pilots = sorted(rng.sample(candidates, 16))
    qpsk = [rng.randrange(4) for _ in range(16)]
    bins = [k % 512 for k in pilots]
    dut.rst_n.value = 0
    dut.ant_mask.value = ant_mask
    dut.cp_long.value = cp_long
    dut.track_par.value = track_bits(gains, nco_en, slip_en)
    dut.table_bins.value = sum(b << (9 * j) for j, b in enumerate(bins))
    dut.table_qpsk.value = sum(q << (2 * j) for j, q in enumerate(qpsk))
    dut.pil_index.value = 0
    dut.pil_data_flat.value = 0
    dut.pil_tag_flat.value = 0
    dut.pilh_index.value = 0
    dut.pilh_data_flat.value = 0
    dut.chest_corr_pkt.value = 0
    dut.chest_corr_delta.value = 0
    await drive_idle(dut)
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for cycle in range(200):
        await FallingEdge(dut.clk)
        if int(dut.norm_ready.value):
            log(f"normalizer ready {cycle} cycles after reset")
            break
    else:
        raise AssertionError("norm_ready did not rise within 200 cycles")

    # Channel estimates of the pilots
    estimates = [
        [(rng.randint(-2500, 2500), rng.randint(-2500, 2500)) for _ in range(NUM_ANT)] for _ in range(16)
    ]
    await send_estimates(dut, estimates)
    return monitor, bins, qpsk, estimates


async def send_estimates(dut, estimates):
    for j in range(16):
        dut.pilh_valid.value = 1
        dut.pilh_index.value = j
        dut.pilh_data_flat.value = sum(pack16(*estimates[j][a]) << (32 * a) for a in range(NUM_ANT))
        await FallingEdge(dut.clk)
    dut.pilh_valid.value = 0


def pilot_bins_of(plant, m, pilots_signed, qpsk, estimates, noise, rng):
    """Received pilot bins per pilot and antenna."""
    phase = plant.phase(m)
    slope = plant.timing(m) / 512
    values = []
    for j, k in enumerate(pilots_signed):
        turn = cmath.exp(2j * math.pi * (phase + slope * k))
        point = complex(-1 if qpsk[j] & 1 else 1, -1 if qpsk[j] & 2 else 1) / math.sqrt(2)
        row = []
        for a in range(NUM_ANT):
            h = complex(*estimates[j][a])
            y = h * point * turn + complex(rng.gauss(0, noise), rng.gauss(0, noise))
            row.append((int(round(y.real)), int(round(y.imag))))
        values.append(row)
    return values


async def run_packet(dut, monitor, rng, plant, bins, qpsk, estimates, settings, num_symbols, pkt=0, noise=20.0,
                     max_gap=0, symbol_gap=SYMBOL_GAP, latency_limit=RESULT_LATENCY):
    """Drive one packet, compare every output with the model and return the
    per-symbol records. Results are matched to symbols in order, so the next
    symbol's pilots may arrive before the previous result."""
    gains, nco_en, slip_en, cp_long, ant_mask, chest_delta = settings
    pilots_signed = [signed_bin(b) for b in bins]
    model = new_tracker(bins, gains, nco_en, slip_en, cp_long, ant_mask)
    failures = []
    records = []
    waiting = []
    trk_base = len(monitor.trk)

    # Check one symbol once its result and correction window have passed
    def check(m, tag, values, last_pilot_cycle):
        theta = pilot_angles(values, estimates, qpsk, ant_mask)
        want = track_symbol(model, theta, tag, chest_delta)
        cycle, tag_out, phase, slope = monitor.trk[trk_base + m]
        corr = [c for c in monitor.corr if c[0] == cycle + CORR_AFTER_TRK]
        slip = [c for c in monitor.slip if c[0] == cycle]
        where = f"symbol {m}"
        want_tag = tag_bits(pkt, m, tag["last"], tag["slip"], tag["nco_ver"])
        if (tag_out, phase, slope) != (want_tag, want.phase, want.slope):
            failures.append(
                f"{where}: tag {tag_out:x} phase {phase} slope {slope}, "
                f"want {want_tag:x} {want.phase} {want.slope}"
            )
        latency = cycle - (last_pilot_cycle + 1)
        if m == num_symbols - 1:
            log(f"result {latency} cycles after the last pilot")
        if latency_limit is not None and latency > latency_limit:
            failures.append(f"{where}: result {latency} cycles after the last pilot, limit {latency_limit}")
        got_corr = corr[0][2] if corr else None
        if len(corr) > 1 or got_corr != want.correction:
            failures.append(f"{where}: correction {corr}, want {want.correction}")
        got_slip = slip[0][2] if slip else None
        if len(slip) > 1 or got_slip != want.slip_late:
            failures.append(f"{where}: slip {slip}, want {want.slip_late}")

        # The plant applies what the tracker asked for
        if got_corr is not None:
            if tag["nco_ver"] != len(plant.corrections) % 16:
                failures.append(f"{where}: correction from a symbol without the previous one")
            plant.corrections.append((got_corr, m + plant.corr_delay))
        if got_slip is not None:
            if any(start > m for _, start in plant.slips):
                failures.append(f"{where}: slip requested while one is in flight")
            plant.slips.append((got_slip, m + plant.slip_delay))
        records.append(
            {
                "m": m,
                "phase_error": wrap_turns(phase / 65536 - plant.phase(m)),
                "slope_error": slope / 2**24 - plant.timing(m) / 512,
                "timing": plant.timing(m),
                "freq_residual": plant.phase(m + 1) - plant.phase(m) if m + 1 < num_symbols else 0.0,
                "correction": got_corr,
                "slip": got_slip,
            }
        )

    # Check every waiting symbol whose outputs are complete
    def settle():
        while waiting:
            m = waiting[0][0]
            if len(monitor.trk) <= trk_base + m:
                return
            if monitor.cycle < monitor.trk[trk_base + m][0] + CORR_AFTER_TRK:
                return
            check(*waiting.pop(0))

    # Wait until the symbols that can affect symbol m are checked
    async def catch_up(m, limit):
        for _ in range(limit):
            settle()
            if not waiting or waiting[0][0] > m:
                return True
            await FallingEdge(dut.clk)
        return False

    # The channel estimator's correction arrives before the data
    dut.chest_corr_valid.value = 1
    dut.chest_corr_pkt.value = pkt
    dut.chest_corr_delta.value = chest_delta & 0xFFFFFFFF
    await FallingEdge(dut.clk)
    dut.chest_corr_valid.value = 0

    nearest = min(plant.corr_delay, plant.slip_delay)
    for m in range(num_symbols):
        if not await catch_up(m - nearest, 400):
            failures.append(f"symbol {m - nearest}: no tracker result")
            break
        tag = {
            "pkt": pkt,
            "index": m,
            "last": int(m == num_symbols - 1),
            "slip": plant.slip_flag(m),
            "nco_ver": plant.nco_version(m),
        }
        values = pilot_bins_of(plant, m, pilots_signed, qpsk, estimates, noise, rng)
        order = list(range(16))
        rng.shuffle(order)
        last_pilot_cycle = monitor.cycle
        for j in order:
            dut.pil_valid.value = 1
            dut.pil_index.value = j
            dut.pil_tag_flat.value = tag_bits(pkt, m, tag["last"], tag["slip"], tag["nco_ver"])
            dut.pil_data_flat.value = sum(pack16(*values[j][a]) << (32 * a) for a in range(NUM_ANT))
            last_pilot_cycle = monitor.cycle
            await FallingEdge(dut.clk)
            gap = rng.randint(0, max_gap) if max_gap else 0
            dut.pil_valid.value = 0
            for _ in range(gap):
                await FallingEdge(dut.clk)
        dut.pil_valid.value = 0
        waiting.append((m, tag, values, last_pilot_cycle))
        for _ in range(symbol_gap):
            await FallingEdge(dut.clk)
            settle()
    if not await catch_up(num_symbols - 1, 400):
        failures.append("the last symbols have no tracker result")
    extra = len(monitor.trk) - trk_base - num_symbols
    if extra:
        failures.append(f"{extra} tracker results beyond the packet's symbols")
    return records, failures


def report(records, name):
    for r in records:
        note = ""
        if r["correction"] is not None:
            note += f" correction {r['correction']}"
        if r["slip"] is not None:
            note += f" slip late={r['slip']}"
        log(
            f"{name} symbol {r['m']:2d}: phase error {r['phase_error']:+.5f} turn, "
            f"slope error {r['slope_error'] * 512:+.4f} sample, timing {r['timing']:+.3f}{note}"
        )


def finish(failures):
    for line in failures[:20]:
        log(f"FAIL {line}")
    assert not failures, f"{len(failures)} failures"


@cocotb.test()
async def constant_phase(dut):
    """A constant phase rotation is removed."""
    rng = random.Random(SEED)
    log(f"{NUM_ANT} antennas")
    monitor, bins, qpsk, estimates = await setup(dut, rng)
    plant = Plant(rng, phase0=0.09, freq=0.0, chest_delta=0, chest_start=2, timing0=0.0, drift=0.0, cp_long=0)
    settings = (DEFAULT_GAINS, 0, 0, 0, 0xF, 0)

    # Pilots of a long symbol are not tracked
    for j in range(16):
        dut.pil_valid.value = 1
        dut.pil_index.value = j
        dut.pil_tag_flat.value = (0 << 16) | (0 << 6)
        dut.pil_data_flat.value = rng.getrandbits(32 * NUM_ANT)
        await FallingEdge(dut.clk)
    dut.pil_valid.value = 0
    for _ in range(SYMBOL_GAP):
        await FallingEdge(dut.clk)
    ignored = len(monitor.trk)

    # A long symbol starts a new estimate set
    await send_estimates(dut, estimates)
    records, failures = await run_packet(dut, monitor, rng, plant, bins, qpsk, estimates, settings, 20)
    if ignored:
        failures.append(f"{ignored} tracker results for a long symbol")
    report(records, "constant")
    for r in records[12:]:
        if abs(r["phase_error"]) > 0.003:
            failures.append(f"symbol {r['m']}: phase error {r['phase_error']:.5f} turn")
    finish(failures)


@cocotb.test()
async def phase_drift(dut):
    """A linear phase drift is followed without lag, with no NCO feedback,
    on two antennas of four."""
    rng = random.Random(SEED + 1)
    monitor, bins, qpsk, estimates = await setup(dut, rng, ant_mask=0x9)
    plant = Plant(rng, phase0=-0.1, freq=0.013, chest_delta=0, chest_start=2, timing0=0.2, drift=0.0, cp_long=0)
    settings = (DEFAULT_GAINS, 0, 0, 0, 0x9, 0)
    records, failures = await run_packet(dut, monitor, rng, plant, bins, qpsk, estimates, settings, 32)
    report(records, "drift")
    for r in records[20:]:
        if abs(r["phase_error"]) > 0.003:
            failures.append(f"symbol {r['m']}: phase error {r['phase_error']:.5f} turn")
        if abs(r["slope_error"] * 512) > 0.05:
            failures.append(f"symbol {r['m']}: slope error {r['slope_error'] * 512:.4f} sample")
    finish(failures)


@cocotb.test()
async def nco_loop(dut):
    """The channel estimator's correction lands at data symbol 5 (window 7)
    and each of the tracker's own corrections six windows after the symbol it
    was measured on; corrections come only from symbols that carry the
    previous one, and the residual frequency is removed. The pilots of each
    symbol follow the previous symbol's closely, so results are still being
    formed when the next pilots arrive."""
    rng = random.Random(SEED + 2)
    monitor, bins, qpsk, estimates = await setup(dut, rng, cp_long=1, nco_en=1)
    period = 640
    chest_delta = int(round(0.011 * 2**32 / period))
    plant = Plant(
        rng, phase0=0.05, freq=chest_delta * period / 2**32 + 0.004, chest_delta=chest_delta,
        chest_start=CHEST_LANDING, timing0=0.0, drift=0.0, cp_long=1, corr_delay=LANDING_WINDOWS,
    )
    settings = (DEFAULT_GAINS, 1, 0, 1, 0xF, chest_delta)
    records, failures = await run_packet(
        dut, monitor, rng, plant, bins, qpsk, estimates, settings, 48, pkt=1, symbol_gap=BACK_TO_BACK_GAP,
        latency_limit=None,
    )
    report(records, "nco")
    corrections = [r for r in records if r["correction"] is not None]
    log(f"nco: {len(corrections)} corrections")
    if len(corrections) < 2:
        failures.append(f"only {len(corrections)} corrections issued")
    for r in records[:CHEST_LANDING]:
        if r["correction"] is not None:
            failures.append(f"symbol {r['m']}: correction before the estimator's one arrived")

    # Expect a positive delta for a residual that advances the phase, since the plant subtracts it
    first = records[CHEST_LANDING]["correction"]
    if first is None:
        failures.append("no correction from the first symbol that carries the estimator's one")
    elif first <= 0:
        failures.append(f"a residual that advances the phase gave the correction {first}")
    for r in records[30:]:
        if abs(r["phase_error"]) > 0.004:
            failures.append(f"symbol {r['m']}: phase error {r['phase_error']:.5f} turn")
    residual = max(abs(r["freq_residual"]) for r in records[36:-1])
    log(f"nco: residual frequency {residual:.5f} turn per symbol over the last symbols")
    if residual > 0.0015:
        failures.append(f"residual frequency {residual:.5f} turn per symbol")
    finish(failures)


@cocotb.test()
async def slope_drift_slips(dut):
    """A linear timing drift makes the tracker slip the window one sample
    earlier each time the filtered drift passes half a sample. Each slip
    lands six windows after the symbol it was measured on."""
    rng = random.Random(SEED + 3)
    monitor, bins, qpsk, estimates = await setup(dut, rng, slip_en=1)
    plant = Plant(
        rng, phase0=0.3, freq=0.0, chest_delta=0, chest_start=CHEST_LANDING, timing0=0.1, drift=0.06, cp_long=0,
        corr_delay=LANDING_WINDOWS, slip_delay=LANDING_WINDOWS,
    )
    settings = (DEFAULT_GAINS, 0, 1, 0, 0xF, 0)
    records, failures = await run_packet(
        dut, monitor, rng, plant, bins, qpsk, estimates, settings, 40, max_gap=12
    )
    report(records, "slip")
    slips = [r for r in records if r["slip"] is not None]
    log(f"slip: {len(slips)} slips")
    if len(slips) < 2:
        failures.append(f"{len(slips)} slips for a drift of 2.4 samples")
    if any(r["slip"] != 0 for r in slips):
        failures.append("a slip moved the window the wrong way")
    for r in records[12:]:
        if abs(r["timing"]) > 1.0:
            failures.append(f"symbol {r['m']}: window {r['timing']:.3f} samples off")
        if abs(r["slope_error"] * 512) > 0.08:
            failures.append(f"symbol {r['m']}: slope error {r['slope_error'] * 512:.4f} sample")
    finish(failures)


@cocotb.test()
async def reset_and_new_table(dut):
    """A reset in the middle of a packet, pilots from the first cycle after
    it, then a new pilot table: the held pilots are dropped by the long
    symbol, the normalizer is recomputed and the next packet is tracked from
    its start, with its first pilot in the first cycle after the table is
    ready."""
    rng = random.Random(SEED + 4)
    monitor, bins, qpsk, estimates = await setup(dut, rng, nco_en=1)
    plant = Plant(
        rng, phase0=0.02, freq=0.002, chest_delta=0, chest_start=CHEST_LANDING, timing0=0.0, drift=0.0, cp_long=0,
        corr_delay=LANDING_WINDOWS, slip_delay=LANDING_WINDOWS,
    )
    settings = (DEFAULT_GAINS, 1, 0, 0, 0xF, 0)
    records, failures = await run_packet(dut, monitor, rng, plant, bins, qpsk, estimates, settings, 3)
    abandoned_tag = tag_bits(0, 3, 0, plant.slip_flag(3), plant.nco_version(3))
    for j in range(8):
        dut.pil_valid.value = 1
        dut.pil_index.value = j
        dut.pil_tag_flat.value = abandoned_tag
        await FallingEdge(dut.clk)
    dut.pil_valid.value = 0
    for _ in range(10):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    before = len(monitor.trk)

    # Send the rest of the abandoned symbol from the first cycle after reset, then a long symbol
    for j in range(8, 16):
        dut.pil_valid.value = 1
        dut.pil_index.value = j
        dut.pil_tag_flat.value = abandoned_tag
        await FallingEdge(dut.clk)
    for j in range(16):
        dut.pil_valid.value = 1
        dut.pil_index.value = j
        dut.pil_tag_flat.value = (1 << 18) | (1 << 16)
        await FallingEdge(dut.clk)
    dut.pil_valid.value = 0
    for _ in range(SYMBOL_GAP):
        await FallingEdge(dut.clk)
    if len(monitor.trk) != before:
        failures.append("a tracker result after the reset for the abandoned symbol")

    # Load a new table and wait for the normalizer
    candidates = [k for k in range(-USED_HALF, USED_HALF + 1) if k != 0]
    pilots = sorted(rng.sample(candidates, 16))
    bins = [k % 512 for k in pilots]
    dut.table_bins.value = sum(b << (9 * j) for j, b in enumerate(bins))
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    if int(dut.norm_ready.value):
        failures.append("norm_ready stayed high after a table change")
    for cycle in range(200):
        await FallingEdge(dut.clk)
        if int(dut.norm_ready.value):
            log(f"normalizer ready {cycle + 2} cycles after the table change")
            break
    else:
        failures.append("norm_ready did not return")
    await send_estimates(dut, estimates)
    plant = Plant(
        rng, phase0=-0.03, freq=0.001, chest_delta=0, chest_start=CHEST_LANDING, timing0=0.3, drift=0.01, cp_long=0,
        corr_delay=LANDING_WINDOWS, slip_delay=LANDING_WINDOWS,
    )
    more, more_failures = await run_packet(dut, monitor, rng, plant, bins, qpsk, estimates, settings, 16, pkt=1)
    report(more, "after reset")
    failures += more_failures
    finish(failures)


SYMBOL_STEP_CP64 = 288
CHEST_CORR_AFTER_LS2 = 238
EQUALIZER_DEADLINE = 79


def bit_reverse8(value):
    return int(f"{value:08b}"[::-1], 2)


def bin_store_times(pilots_signed, sym_ready):
    """Cycles in which the bin store hands over the pilots of a symbol: the
    FFT writes pair (k, k+256) in bit-reversed order of k, the pair at
    position i is written in cycle sym_ready - 257 + i, and pilots leave one
    per cycle, at the earliest four cycles after their write, element 0 first."""
    order = sorted(
        (bit_reverse8((k % 512) % 256), (k % 512) // 256, j) for j, k in enumerate(pilots_signed)
    )
    times = {}
    previous = None
    for position, _, j in order:
        cycle = sym_ready - 253 + position
        if previous is not None:
            cycle = max(cycle, previous + 1)
        times[j] = cycle
        previous = cycle
    return times


def estimate_times(pilots_signed, ls2_ready):
    """Cycles in which the channel estimator hands over the pilot estimates:
    natural pair m is read in cycle m - 155 (m >= 156) or 101 + m (m <= 100)
    after LS2's sym_ready, written 20 cycles later, and pilots leave in
    ascending signed bin, one per cycle, at the earliest two cycles after
    their word is written."""
    times = {}
    previous = None
    for k, j in sorted((k, j) for j, k in enumerate(pilots_signed)):
        pair = (k % 512) // 2
        read = pair - 155 if pair >= 156 else 101 + pair
        cycle = ls2_ready + read + 22
        if previous is not None:
            cycle = max(cycle, previous + 1)
        times[j] = cycle
        previous = cycle
    return times


@cocotb.test()
async def first_symbol_order(dut):
    """Back-to-back symbols at CP 64 in the order the bin store and the channel
    estimator deliver them: the first data symbol's pilots interleave with the
    new packet's estimates, which differ from the previous packet's. Every
    result must use the new estimates and arrive by cycle 79 after sym_ready,
    the latest that the equalizer takes."""
    rng = random.Random(SEED + 5)
    monitor, bins, qpsk, old_estimates = await setup(dut, rng)

    # Pilots that reach the tracker before their estimate, then the latest ones
    candidates = [k for k in range(-USED_HALF, USED_HALF + 1) if k not in (0, 190)]
    latest = sorted(candidates, key=lambda k: bin_store_times([k], 0)[0])[-8:]
    early = rng.sample([k for k in range(100, USED_HALF + 1) if k not in latest + [190]], 7)
    pilots_signed = sorted(early + latest + [190])
    bins = [k % 512 for k in pilots_signed]
    dut.table_bins.value = sum(b << (9 * j) for j, b in enumerate(bins))
    for _ in range(200):
        await FallingEdge(dut.clk)
        if int(dut.norm_ready.value):
            break
    else:
        raise AssertionError("norm_ready did not return after the table change")

    # Previous packet, tracked with the old estimates
    await send_estimates(dut, old_estimates)
    plant = Plant(rng, phase0=0.2, freq=0.0, chest_delta=0, chest_start=2, timing0=0.0, drift=0.0, cp_long=0)
    settings = (DEFAULT_GAINS, 0, 0, 0, 0xF, 0)
    records, failures = await run_packet(dut, monitor, rng, plant, bins, qpsk, old_estimates, settings, 2)

    # Schedule of the next packet, counted from LS2's sym_ready
    pkt = 1
    num_symbols = 5
    chest_delta = int(round(0.004 * 2**32 / 576))
    new_estimates = [
        [(rng.randint(-2500, 2500), rng.randint(-2500, 2500)) for _ in range(NUM_ANT)] for _ in range(16)
    ]
    plant = Plant(
        rng, phase0=-0.15, freq=chest_delta * 576 / 2**32 + 0.002, chest_delta=chest_delta, chest_start=4,
        timing0=0.3, drift=0.0, cp_long=0,
    )
    events = {}

    def add(cycle, kind, payload):
        events.setdefault(cycle, []).append((kind, payload))

    for long_kind, ready in ((0, -SYMBOL_STEP_CP64), (1, 0)):
        for j, cycle in bin_store_times(pilots_signed, ready).items():
            add(cycle, "pil", (j, (pkt << 18) | (long_kind << 16), rng.getrandbits(32 * NUM_ANT)))
    estimate_at = estimate_times(pilots_signed, 0)
    for j, cycle in estimate_at.items():
        add(cycle, "pilh", j)
    add(CHEST_CORR_AFTER_LS2, "corr", None)
    symbols = []
    for m in range(num_symbols):
        ready = SYMBOL_STEP_CP64 * (m + 1)
        tag = {"index": m, "last": int(m == num_symbols - 1), "slip": 0, "nco_ver": plant.nco_version(m)}
        values = pilot_bins_of(plant, m, pilots_signed, qpsk, new_estimates, 20.0, rng)
        times = bin_store_times(pilots_signed, ready)
        tag_word = tag_bits(pkt, m, tag["last"], 0, tag["nco_ver"])
        for j, cycle in times.items():
            data = sum(pack16(*values[j][a]) << (32 * a) for a in range(NUM_ANT))
            add(cycle, "pil", (j, tag_word, data))
        symbols.append((m, ready, tag, values, max(times.values())))
    early_count = sum(1 for j in range(16) if bin_store_times(pilots_signed, SYMBOL_STEP_CP64)[j] < estimate_at[j])
    log(f"order: {early_count} pilots of data symbol 0 arrive before their estimate")
    if early_count == 0:
        failures.append("no pilot arrives before its estimate")

    # Drive the schedule cycle by cycle
    first = min(events)
    last = SYMBOL_STEP_CP64 * num_symbols + 120
    trk_before = len(monitor.trk)
    pil_before = len(monitor.pil)
    for cycle in range(first, last):
        dut.pil_valid.value = 0
        dut.pilh_valid.value = 0
        dut.chest_corr_valid.value = 0
        for kind, payload in events.get(cycle, []):
            if kind == "pil":
                j, tag_word, data = payload
                dut.pil_valid.value = 1
                dut.pil_index.value = j
                dut.pil_tag_flat.value = tag_word
                dut.pil_data_flat.value = data
            elif kind == "pilh":
                dut.pilh_valid.value = 1
                dut.pilh_index.value = payload
                dut.pilh_data_flat.value = sum(
                    pack16(*new_estimates[payload][a]) << (32 * a) for a in range(NUM_ANT)
                )
            else:
                dut.chest_corr_valid.value = 1
                dut.chest_corr_pkt.value = pkt
                dut.chest_corr_delta.value = chest_delta & 0xFFFFFFFF
        await FallingEdge(dut.clk)
    await drive_idle(dut)

    # Number the monitor's cycles like the schedule
    # The monitor sees an input one cycle after the design has sampled it.
    base = monitor.pil[pil_before] - 1 - first
    log(f"order: schedule cycle 0 is monitor cycle {base}")

    # Compare with the model on the new estimates
    model = new_tracker(bins)
    results = monitor.trk[trk_before:]
    if len(results) != num_symbols:
        failures.append(f"{len(results)} tracker results for {num_symbols} data symbols")
    for (m, ready, tag, values, last_pilot), result in zip(symbols, results):
        theta = pilot_angles(values, new_estimates, qpsk, 0xF)
        want = track_symbol(model, theta, tag, chest_delta)
        cycle, tag_out, phase, slope = result
        cycle -= base
        want_tag = tag_bits(pkt, m, tag["last"], 0, tag["nco_ver"])
        log(
            f"order symbol {m}: sym_ready {ready}, last pilot {last_pilot}, result {cycle} "
            f"({cycle - ready} after sym_ready), phase error {wrap_turns(phase / 65536 - plant.phase(m)):+.5f} turn"
        )
        if (tag_out, phase, slope) != (want_tag, want.phase, want.slope):
            failures.append(
                f"symbol {m}: tag {tag_out:x} phase {phase} slope {slope}, "
                f"want {want_tag:x} {want.phase} {want.slope}"
            )
        if cycle - ready > EQUALIZER_DEADLINE:
            failures.append(f"symbol {m}: result {cycle - ready} cycles after sym_ready, limit {EQUALIZER_DEADLINE}")
        if cycle - last_pilot != RESULT_LATENCY:
            failures.append(f"symbol {m}: result {cycle - last_pilot} cycles after the last pilot")
    finish(failures)


def round_trip_delta(chest_delta, cp_long):
    """The correction the tracker would derive from a frequency state of
    chest_delta times the symbol period."""
    period = 640 if cp_long else 576
    freq = int(wrap(int(saturate(chest_delta, 22)[0]) * period, 32))
    return pilot_track.nco_delta(freq, cp_long)


@cocotb.test()
async def correction_across_packets(dut):
    """A packet whose last symbol issues an NCO correction is followed by a
    packet with a large estimator correction that reaches the FFT only at
    data symbol 5. The new packet's in-flight correction must stay the
    estimator's delta times the period until that symbol takes it. The first
    packet has six data symbols, so that its last one is the first to carry
    its own estimator's correction and closes the loop."""
    rng = random.Random(SEED + 6)
    monitor, bins, qpsk, estimates = await setup(dut, rng, nco_en=1)
    settings_of = lambda delta: (DEFAULT_GAINS, 1, 0, 0, 0xF, delta)

    # Six-symbol packet that ends with a correction of its own
    delta_a = int(round(0.003 * 2**32 / 576))
    plant = Plant(
        rng, phase0=0.1, freq=delta_a * 576 / 2**32 + 0.006, chest_delta=delta_a, chest_start=CHEST_LANDING,
        timing0=0.0, drift=0.0, cp_long=0, corr_delay=LANDING_WINDOWS, slip_delay=LANDING_WINDOWS,
    )
    records, failures = await run_packet(
        dut, monitor, rng, plant, bins, qpsk, estimates, settings_of(delta_a), CHEST_LANDING + 1
    )
    if len(records) <= CHEST_LANDING or records[-1]["correction"] is None:
        failures.append("the first packet's last symbol issued no correction")

    # Large estimator correction whose round trip through the frequency state differs
    delta_b = 1500007
    log(f"across: estimator delta {delta_b}, round trip {round_trip_delta(delta_b, 0)}")
    if round_trip_delta(delta_b, 0) == delta_b:
        failures.append("the estimator delta survives the round trip, so the test is blind")
    plant = Plant(
        rng, phase0=-0.2, freq=delta_b * 576 / 2**32 + 0.002, chest_delta=delta_b, chest_start=CHEST_LANDING,
        timing0=0.0, drift=0.0, cp_long=0, corr_delay=LANDING_WINDOWS, slip_delay=LANDING_WINDOWS,
    )
    more, more_failures = await run_packet(
        dut, monitor, rng, plant, bins, qpsk, estimates, settings_of(delta_b), 10, pkt=1
    )
    report(records, "across first")
    report(more, "across second")
    failures += more_failures
    if len(more) <= CHEST_LANDING or more[CHEST_LANDING]["correction"] is None:
        failures.append("no correction from the first symbol that carries the estimator's one")
    finish(failures)


def exact_pilot(target, estimate, qpsk):
    """Received bins of one pilot whose measured angle is exactly target."""
    turn = target / 65536
    point = complex(-1 if qpsk & 1 else 1, -1 if qpsk & 2 else 1) / math.sqrt(2)
    rotation = cmath.exp(2j * math.pi * turn)

    # Try a few magnitudes, since the angle can skip a code near one of them
    for magnitude in (9000, 7919, 6007):
        base = []
        for h_re, h_im in estimate:
            h = complex(h_re, h_im)
            y = magnitude * h / max(abs(h), 1.0) * point * rotation
            base.append((int(round(y.real)), int(round(y.imag))))
        for d_re in range(-5, 6):
            for d_im in range(-5, 6):
                row = [(base[0][0] + d_re, base[0][1] + d_im)] + base[1:]
                if pilot_angles([row], [estimate], [qpsk], 0xF)[0] == int(wrap(target, 16)):
                    return row
    raise AssertionError(f"no bins give the angle {target}")


def predicted_phase(model):
    """Unrounded phase prediction of the model's next symbol, with version 1
    in the tag."""
    c = model.nco is not None and model.nco.version == 1
    return (model.ph + model.fr - (model.nco.off if c else 0)) % (1 << 32)


@cocotb.test()
async def packet_without_estimator_correction(dut):
    """A packet whose estimate set was completed by a correction for the other
    packet bit starts with no correction in its frequency state. The pilots
    are placed so that the phase prediction of symbol 3 sits two units of
    2^-32 turn below a rounding edge of the result, where a correction of one
    unit per symbol would show."""
    rng = random.Random(SEED + 7)
    gains = (1, 15, 1, 4)
    monitor, bins, qpsk, estimates = await setup(dut, rng, gains=gains)
    pkt = 0
    edge_symbol = 3
    edge = (1 << 16) - 2
    num_symbols = 6

    # Choose the common residual of every symbol ahead of the edge
    def run_model(residuals):
        model = new_tracker(bins, gains)
        for m, e in enumerate(residuals):
            if m == 0:
                model.start(None)
            phq = int(round_shift(predicted_phase(model), 16)) % (1 << 16)
            theta = [int(wrap(phq + e, 16))] * 16
            tag = {"index": m, "slip": 0, "nco_ver": 1}
            track_symbol(model, theta, tag)
        return model

    residuals = None
    for attempt in range(400):
        first = [rng.randrange(-4000, 4000) for _ in range(edge_symbol - 1)]
        model = run_model(first)
        before = predicted_phase(model)
        for e in range(-8191, 8192):
            trial = run_model(first + [e])
            if predicted_phase(trial) % (1 << 16) == edge:
                residuals = first + [e]
                break
        if residuals is not None:
            break
    if residuals is None:
        raise AssertionError("no residuals reach the rounding edge")
    residuals += [1] + [rng.randrange(-2000, 2000) for _ in range(num_symbols - edge_symbol - 1)]
    log(f"edge: residuals {residuals}, found after {attempt + 1} attempts")

    # Complete the estimate set with the other packet's correction
    dut.chest_corr_valid.value = 1
    dut.chest_corr_pkt.value = 1 - pkt
    dut.chest_corr_delta.value = 12345
    await FallingEdge(dut.clk)
    dut.chest_corr_valid.value = 0

    model = new_tracker(bins, gains)
    failures = []
    trk_before = len(monitor.trk)
    for m, e in enumerate(residuals):
        if m == 0:
            model.start(None)
        php = predicted_phase(model)
        phq = int(round_shift(php, 16)) % (1 << 16)
        theta = [int(wrap(phq + e, 16))] * 16
        values = [exact_pilot(theta[j], estimates[j], qpsk[j]) for j in range(16)]
        tag = {"index": m, "last": int(m == num_symbols - 1), "slip": 0, "nco_ver": 1}
        want = track_symbol(model, theta, tag)
        if m == edge_symbol:
            log(f"edge: symbol {m} prediction {php % (1 << 16)} mod 2^16, residual {want.dp}")
        tag_word = tag_bits(pkt, m, tag["last"], 0, 1)
        for j in range(16):
            dut.pil_valid.value = 1
            dut.pil_index.value = j
            dut.pil_tag_flat.value = tag_word
            dut.pil_data_flat.value = sum(pack16(*values[j][a]) << (32 * a) for a in range(NUM_ANT))
            await FallingEdge(dut.clk)
        dut.pil_valid.value = 0
        for _ in range(SYMBOL_GAP):
            await FallingEdge(dut.clk)
        results = monitor.trk[trk_before:]
        if len(results) != m + 1:
            failures.append(f"symbol {m}: {len(results)} results")
            break
        _, tag_out, phase, slope = results[m]
        log(f"edge symbol {m}: phase {phase} slope {slope}, model {want.phase} {want.slope}")
        if (tag_out, phase, slope) != (tag_word, want.phase, want.slope):
            failures.append(f"symbol {m}: tag {tag_out:x} phase {phase} slope {slope}, "
                            f"want {tag_word:x} {want.phase} {want.slope}")
    if monitor.corr or monitor.slip:
        failures.append("a correction or slip with both disabled")
    finish(failures)
