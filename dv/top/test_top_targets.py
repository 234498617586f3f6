"""Target measurements through the whole receiver, checked against the reference model."""

import os
import time

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import top_packets as tp
import top_targets as tt
from top_checks import BUILD_MASK, DRAIN_MARGIN, QUIET_CYCLES, configure, model_tables, packets_issued
from top_env import BUILD_DIR, REGS, Runner, check_assertions, reset, start

LATE_READ_LIMIT = tt.READ_MARGIN // 2


def env_int(name, default):
    return int(os.environ.get(name, default))


def env_list(name, default):
    return [item for item in os.environ.get(name, default).split(",") if item]


def run_expected(run):
    """The model's packets, strobes and counters of a run in the form the packet tests use."""
    result = run.result
    return tp.Expected(beats=result.beats, packets=result.packets, events=result.events,
                       configs=[run.config] * len(result.packets), cuts=result.cuts)


async def read_words(apb, read):
    for address in read.words:
        read.seen[address] = await apb.read_ok(address)


async def wait_until(dut, cycle):
    now = int(dut.cycle.value)
    if cycle > now:
        await ClockCycles(dut.clk, cycle - now)


async def stream_run(dut, apb, runner, tables, run, what):
    """Stream one run from reset, read the results at the planned cycles and compare with the model.

    Returns the run's own problems and the indexes of beats that differ.
    """
    tt.expect_run(run, tables)
    tt.plan_reads(run)
    expected = run_expected(run)
    problems = []
    await reset(dut)
    await configure(dut, apb, tables, run.config)
    run_id = await runner.run(tp.stimulus(run.samples, BUILD_MASK))
    origin = runner.start_cycle(run_id) + 1

    # Read the result registers while the stream runs
    for read in [read for read in run.reads if read.cycle is not None]:
        await wait_until(dut, origin + read.cycle)
        late = int(dut.cycle.value) - origin - read.cycle
        assert late <= LATE_READ_LIMIT, f"{what}: read of packet {read.packet} started {late} cycles late"
        await read_words(apb, read)

    # Drain, then read what the last packet left
    count = len(expected.beats)
    await wait_until(dut, origin + run.cycles)
    seen_count = await wait_beats_quiet(dut, count, what)
    if seen_count != count:
        problems.append(f"{seen_count} beats, model {count}")
    for read in [read for read in run.reads if read.cycle is None]:
        await read_words(apb, read)
    for read in run.reads:
        problems += [f"packet {read.packet}: {problem}" for problem in read.problems]

    # Compare every beat with the model
    beats = runner.beats(run_id)
    bad = []
    for k, beat in enumerate(beats):
        found = tp.compare_beats([beat], expected.beats, k)
        if found:
            bad.append(k)
            if len(bad) <= 3:
                problems.append(found[0])

    # Compare the counters
    counters = {REGS.CNT_DETECT: expected.detections, REGS.CNT_FALSE_TRIG: expected.false_triggers,
                REGS.CNT_SYNC_FAIL: expected.sync_failures, REGS.CNT_PACKET: packets_issued(expected),
                REGS.CNT_DROP: 0, REGS.CNT_ALIGN_OVERRUN: expected.overruns}
    for n, value in counters.items():
        seen = await apb.read_ok(REGS.REG_CNT(n))
        if seen != value:
            problems.append(f"counter {n} reads {seen}, model {value}")
    dut._log.info(f"{what}: {len(run.slots)} packets, {len(run.result.packets)} acquired by the model, "
                  f"{len(beats)} beats, {len(run.reads)} result reads, {len(problems)} problems")
    return problems, bad


async def wait_beats_quiet(dut, count, what):
    """Wait for count beats or a long rest, then check that nothing more comes out."""
    waited = 0
    rested = 0
    last = int(dut.beat_count.value)
    while int(dut.beat_count.value) < count and waited < DRAIN_MARGIN + 2000 and rested < 1600:
        await ClockCycles(dut.clk, 64)
        waited += 64
        seen = int(dut.beat_count.value)
        rested = rested + 64 if seen == last else 0
        last = seen
    await ClockCycles(dut.clk, QUIET_CYCLES)
    return int(dut.beat_count.value)


def slot_problems(outcomes, run_problems):
    """Name each slot that is not identical, then the run's own problems."""
    named = [f"{outcome['label']}: not identical" for outcome in outcomes if not outcome["identical"]]
    return named + run_problems


@cocotb.test()
async def random_state_in_effect(dut):
    """The outputs are known at time zero, so the run started from a drawn state and not from unknowns."""
    names = ("m_axis_tvalid", "m_axis_tdata", "m_axis_tuser", "prdata", "pready", "irq")
    unknown = [name for name in names if not getattr(dut, name).value.is_resolvable]
    assert not unknown, f"outputs unknown at time zero, so no random state was drawn: {unknown}"
    dut._log.info("random state: every output known at time zero")

    # Leave reset high, because the next test's reset then falls past time zero, and a two-state start
    # gives rst_n no edge of its own
    dut.rst_n.value = 1


@cocotb.test()
async def timing_through_top(dut):
    """LS1 windows of packets at 10 dB through the whole receiver: every decision equal to the model."""
    tables = model_tables()
    profiles = env_list("CK_TIMING_PROFILES", "indoor,dense")
    count = env_int("CK_TIMING_PACKETS", 5)
    backoff = tt.measure_config(num_data=1).timing.backoff
    apb = await start(dut)
    runner = Runner(dut, "timing")
    kinds = ("inside", "early", "late", "missed", "sync_fail")
    figures = {profile: {"packets": 0, "rtl": dict.fromkeys(kinds, 0), "model": dict.fromkeys(kinds, 0),
                         "identical": 0} for profile in profiles}
    failures = []
    began = time.time()
    specs = [(f"{profile} {index}", profile, 0.0, f"top/timing/{profile}", index, 0.0, tt.SNR_DB, "qpsk")
             for profile in profiles for index in range(count)]
    for group in tt.split_runs(specs, tt.LEAD + tt.TAIL + 2752):
        run = tt.build_run(tables, group, tt.measure_config(num_data=1))
        problems, bad = await stream_run(dut, apb, runner, tables, run, "timing")
        outcomes = tt.packet_outcomes(run, bad)
        for outcome, slot in zip(outcomes, run.slots):
            read = outcome["read"]
            packet = run.result.packets[outcome["model"]] if outcome["model"] is not None else None

            # Judge the window that the RTL reports and the one that the model decides
            if read is None:
                seen_kind, _ = tt.window_outcome(slot, None, None, backoff)
            else:
                seen_kind, _ = tt.window_outcome(slot, read.seen.get(REGS.REG_RES_FAIL) == 0,
                                                 read.seen.get(REGS.REG_RES_ESTIMATE, 0), backoff)
            model_kind, _ = tt.window_outcome(slot, None if packet is None else packet.decision.ok,
                                              None if packet is None else packet.decision.estimate % tt.SIDX_MOD,
                                              backoff)
            figure = figures[slot.profile]
            figure["packets"] += 1
            figure["rtl"][seen_kind] += 1
            figure["model"][model_kind] += 1
            figure["identical"] += outcome["identical"]
        failures += slot_problems(outcomes, problems)
        done = sum(figure["packets"] for figure in figures.values())
        inside = sum(figure["rtl"]["inside"] for figure in figures.values())
        identical = sum(figure["identical"] for figure in figures.values())
        dut._log.info(f"timing: {done}/{len(specs)} packets, inside {inside}, identical {identical}, "
                      f"{time.time() - began:.0f} s")
    for profile, figure in figures.items():
        dut._log.info(f"timing figure ({profile}, through the RTL): {figure['rtl']['inside']} of {figure['packets']} "
                      f"windows inside the ISI-free prefix, outcomes {figure['rtl']}; model {figure['model']}; "
                      f"{figure['identical']} of {figure['packets']} identical")
    summary = {"snr_db": tt.SNR_DB, "cp": 64, "profiles": figures, "problems": failures}
    tt.write_summary(BUILD_DIR / "timing_summary.json", summary)
    assert not failures, f"{len(failures)} differences from the model, first: {failures[:5]}"
    await check_assertions(dut)


def frequency_offsets():
    """The sweep and the wrap edges, or a named subset of them, each with its packet index."""
    offsets = tt.SWEEP_HZ + tt.WRAP_EDGES_HZ
    chosen = os.environ.get("CK_FREQUENCY_OFFSETS", "ci")
    if chosen == "ci":
        wanted = tt.CI_OFFSETS_HZ
    elif chosen == "all":
        wanted = offsets
    else:
        wanted = [float(value) for value in chosen.split(",")]
    index = {offset: n for n, offset in enumerate(offsets)}
    missing = [offset for offset in wanted if offset not in index]
    assert not missing, f"offsets {missing} are not in the sweep"
    return [(offset, index[offset]) for offset in wanted]


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def coarse_increment(angle):
    """NCO increment that a 16-bit coarse angle over lag 64 loads, as a signed 32-bit step."""
    return -(signed(angle, 16) << 10)


@cocotb.test()
async def frequency_through_top(dut):
    """Carrier offsets at 10 dB through the whole receiver: coarse angle and residual equal to the model."""
    tables = model_tables()
    chosen = frequency_offsets()
    apb = await start(dut)
    runner = Runner(dut, "frequency")
    failures = []
    rows = []
    specs = [(f"{offset / 1e6:+.2f} MHz", "awgn", offset, "top/frequency", index, 0.0, tt.SNR_DB, "qpsk")
             for offset, index in chosen]
    for group in tt.split_runs(specs, tt.LEAD + tt.TAIL + 2752):
        run = tt.build_run(tables, group, tt.measure_config(num_data=1))
        problems, bad = await stream_run(dut, apb, runner, tables, run, "frequency")
        outcomes = tt.packet_outcomes(run, bad)
        for outcome, slot in zip(outcomes, run.slots):
            reads = [read for read in run.reads if read.packet == outcome["model"]]
            seen = {address: value for read in reads for address, value in read.seen.items()}
            row = {"offset_hz": slot.offset_hz, "identical": outcome["identical"], "coarse_hz": None,
                   "corrected_hz": None}
            if REGS.REG_RES_COARSE in seen:
                packet = run.result.packets[outcome["model"]]
                assert coarse_increment(int(packet.angle)) % (1 << 32) == int(packet.incr) % (1 << 32), (
                    "the model's increment is not its coarse angle shifted into a phase step")
                increment = coarse_increment(seen[REGS.REG_RES_COARSE])
                row["coarse_hz"] = slot.offset_hz - tt.increment_hz(increment)
                if REGS.REG_RES_RESIDUAL in seen and seen.get(REGS.REG_RES_FAIL) == 0:
                    final = increment - signed(seen[REGS.REG_RES_RESIDUAL], 32)
                    row["corrected_hz"] = slot.offset_hz - tt.increment_hz(final)
            rows.append(row)
            coarse = "none" if row["coarse_hz"] is None else f"{row['coarse_hz'] / 1e3:.2f} kHz"
            dut._log.info(f"frequency {slot.label}: coarse residual {coarse}, identical {outcome['identical']}")
        failures += slot_problems(outcomes, problems)

    summary = frequency_summary(rows)
    summary["problems"] = failures
    tt.write_summary(BUILD_DIR / "frequency_summary.json", summary)
    for line in summary["lines"]:
        dut._log.info(line)
    assert not failures, f"{len(failures)} differences from the model, first: {failures[:5]}"
    await check_assertions(dut)


def frequency_summary(rows):
    """Residual figures over the sweep within 8 MHz and at each wrap edge."""
    limit = 0.02 * tt.air.SUBCARRIER_SPACING
    sweep = [row for row in rows if abs(row["offset_hz"]) <= 8e6]
    coarse = np.array([row["coarse_hz"] for row in sweep if row["coarse_hz"] is not None])
    corrected = np.array([row["corrected_hz"] for row in sweep if row["corrected_hz"] is not None])
    lines = []
    if len(coarse):
        rms = float(np.sqrt(np.mean(coarse ** 2)))
        lines.append(f"frequency figure (sweep, through the RTL): {len(coarse)} offsets within 8 MHz, coarse residual "
                     f"RMS {rms / 1e3:.2f} kHz, worst {np.max(np.abs(coarse)) / 1e3:.2f} kHz, target below "
                     f"{limit / 1e3:.1f} kHz")
    if len(corrected):
        lines.append(f"frequency figure (sweep, through the RTL): residual after the long pair RMS "
                     f"{np.sqrt(np.mean(corrected ** 2)) / 1e3:.2f} kHz, worst {np.max(np.abs(corrected)) / 1e3:.2f} kHz")
    for row in rows:
        if abs(row["offset_hz"]) > 8e6:
            text = "no acquisition" if row["coarse_hz"] is None else (
                f"coarse residual {row['coarse_hz'] / 1e3:.2f} kHz, after the long pair "
                + ("none" if row["corrected_hz"] is None else f"{row['corrected_hz'] / 1e3:.2f} kHz"))
            lines.append(f"frequency figure (wrap edge {row['offset_hz'] / 1e6:+.2f} MHz, through the RTL): {text}")
    return {"rows": rows, "lines": lines, "offsets": len(rows), "identical": sum(row["identical"] for row in rows)}


@cocotb.test()
async def sampling_through_top(dut):
    """A long packet with a 40 ppm sampling offset through the whole receiver: every beat and slip as the model."""
    tables = model_tables()
    symbols = env_int("CK_SAMPLING_SYMBOLS", 32)
    clean = env_int("CK_SAMPLING_CLEAN", 0)
    config = tt.measure_config(num_data=symbols)
    apb = await start(dut)
    runner = Runner(dut, "sampling")
    failures = []
    figures = {}
    for ppm in ([0.0, 40.0] if clean else [40.0]):
        spec = [(f"{ppm:g} ppm", "awgn", 0.0, "top/sampling", 0, ppm, 20.0, "64qam")]
        run = tt.build_run(tables, spec, tt.measure_config(num_data=symbols), tail=tt.SAMPLING_TAIL)
        problems, bad = await stream_run(dut, apb, runner, tables, run, f"sampling {ppm:g} ppm")
        failures += [f"{ppm:g} ppm: {problem}" for problem in problems]
        beats = runner.beats(runner.run_id)
        slips = await apb.read_ok(REGS.REG_RES_SLIPS)
        late = slips >> REGS.RES_SLIPS_LATE_SHIFT & 0xFF
        early = slips >> REGS.RES_SLIPS_EARLY_SHIFT & 0xFF
        model_slips = run.result.packets[0].slips if run.result.packets else []
        complete = len(beats) == 192 * symbols and all(beat.lanes is not None for beat in beats)
        evm = tt.evm_db(beats, run.slots[0].packet.data, config.eq.out_scale) if complete else None
        figures[ppm] = {"late": late, "early": early, "evm_db": evm,
                        "model_slips": [(int(cycle), bool(is_late), int(window)) for cycle, is_late, window in model_slips]}
        dut._log.info(f"sampling {ppm:g} ppm: {len(beats)} beats, slips late {late} early {early} "
                      f"(model {len(model_slips)} at windows {[window for _, _, window in model_slips]}), EVM "
                      + ("none" if evm is None else f"{evm:.2f} dB"))
    summary = {"symbols": symbols, "figures": {str(ppm): value for ppm, value in figures.items()}, "problems": failures}
    if clean and figures[0.0]["evm_db"] is not None and figures[40.0]["evm_db"] is not None:
        summary["added_db"] = figures[40.0]["evm_db"] - figures[0.0]["evm_db"]
        dut._log.info(f"sampling figure (through the RTL): one {symbols}-symbol 64-QAM packet at 20 dB, EVM "
                      f"{figures[0.0]['evm_db']:.2f} dB at 0 ppm and {figures[40.0]['evm_db']:.2f} dB at 40 ppm, "
                      f"added {summary['added_db']:.2f} dB")
    tt.write_summary(BUILD_DIR / "sampling_summary.json", summary)
    assert not failures, f"{len(failures)} differences from the model, first: {failures[:5]}"
    await check_assertions(dut)
