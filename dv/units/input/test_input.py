"""Input stage tests against a cycle reference of the documented rules."""

import os
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge, Timer

NUM_ANT = int(os.environ.get("CK_NUM_ANT", "1"))
PAIR_W = 48
PIDX_W = 15
DATA_AT = 2 + 2 * NUM_ANT
REARM_AT = DATA_AT + NUM_ANT * PAIR_W
SWITCH_LEAD = 2
FULL_SCALE = (-2048, 2047)


def make_cycles(seed, count, reset_at=(0,)):
    """Random control and data per cycle, with disagreements, gaps and full-scale samples."""
    rng = np.random.default_rng(seed)
    cycles = []
    enable = True
    mask = (1 << NUM_ANT) - 1
    for index in range(count):
        if rng.random() < 0.01:
            enable = not enable
        if rng.random() < 0.02:
            mask = int(rng.integers(0, 1 << NUM_ANT))
        kind = rng.random()
        if kind < 0.7:
            valid = (1 << NUM_ANT) - 1
        elif kind < 0.85:
            valid = 0
        else:
            valid = int(rng.integers(0, 1 << NUM_ANT))
        data = rng.integers(-2048, 2048, size=(NUM_ANT, 2, 2))
        full = rng.random(size=(NUM_ANT, 2, 2)) < 0.02
        data = np.where(full, rng.choice(FULL_SCALE, size=(NUM_ANT, 2, 2)), data)
        rst_n = not any(start <= index < start + 3 for start in reset_at)
        cycles.append(dict(rst_n=rst_n, enable=enable, mask=mask, valid=valid, data=data, rearm=False,
                           rearm_pidx=0))
    return cycles


def make_switch_cycles(seed, count, spacing=120):
    """Random traffic with a mask switch at a re-arm every spacing cycles.

    Each re-arm names the pair that the input would present in its cycle
    without gaps, as the sequencer does, and the three cycles before it, the
    re-arm cycle and the cycles after it carry gaps at random.
    """
    rng = np.random.default_rng(seed)
    cycles = make_cycles(seed, count)
    full = (1 << NUM_ANT) - 1
    for cycle in cycles:
        cycle["enable"] = True
        cycle["mask"] = full
    for rearm in range(spacing, count - spacing // 2, spacing):
        old_mask = cycles[rearm - 1]["mask"]
        new_mask = int(rng.integers(1, full + 1)) if NUM_ANT > 1 else 1
        while NUM_ANT > 1 and new_mask == old_mask:
            new_mask = int(rng.integers(1, full + 1))
        for t in range(rearm, min(count, rearm + spacing)):
            cycles[t]["mask"] = new_mask
        cycles[rearm - 4]["valid"] = full
        for t in range(rearm - 3, rearm + 4):
            cycles[t]["valid"] = 0 if rng.random() < 0.5 else full

        # Resume two pairs after the sample cycle four cycles before the re-arm, as the sequencer does
        outputs = reference(cycles[:rearm - 1])
        last = outputs[rearm - 2]["pidx"]
        cycles[rearm]["rearm"] = True
        cycles[rearm]["rearm_pidx"] = (last + 2) % (1 << PIDX_W)
    return cycles


def pack(cycle):
    word = int(cycle["rst_n"]) | (int(cycle["enable"]) << 1)
    word |= cycle["mask"] << 2
    word |= cycle["valid"] << (2 + NUM_ANT)
    word |= (int(cycle["rearm"]) | cycle["rearm_pidx"] << 1) << REARM_AT
    for a in range(NUM_ANT):
        for j in range(2):
            re = int(cycle["data"][a, j, 0]) & 0xFFF
            im = int(cycle["data"][a, j, 1]) & 0xFFF
            word |= (re | (im << 12)) << (DATA_AT + a * PAIR_W + j * 24)
    return format(word, "x")


def reference(cycles):
    """Expected outputs per cycle: None when smp_valid is low, else the pair and strobes."""
    outputs = [dict(valid=False, mismatch=False, sat=0) for _ in cycles]
    pidx = 0
    hold = False
    held = switch = last_mask = 0
    for u in range(2, len(cycles)):
        t = u - 2
        if not (cycles[u]["rst_n"] and cycles[u - 1]["rst_n"] and cycles[t]["rst_n"]):
            if not cycles[u - 1]["rst_n"] or not cycles[u]["rst_n"]:
                pidx = 0
            hold = False
            last_mask = 0
            continue
        source = cycles[t]

        # Keep the mask of the cycle before a re-arm until the pair two after its resume pair
        if source["rearm"] and t > 0 and cycles[t - 1]["enable"]:
            hold = True
            held = last_mask
            switch = (source["rearm_pidx"] + SWITCH_LEAD) % (1 << PIDX_W)
        if hold and pidx == switch:
            hold = False
        mask = held if hold else source["mask"]
        last_mask = mask
        if not source["enable"]:
            hold = False
        enabled_valid = source["valid"] & mask
        sample = source["enable"] and mask != 0 and enabled_valid == mask
        mismatch = source["enable"] and enabled_valid != 0 and enabled_valid != mask
        sat = 0
        data = np.zeros((NUM_ANT, 2, 2), dtype=np.int64)
        for a in range(NUM_ANT):
            if mask >> a & 1:
                data[a] = source["data"][a]
                if sample and np.isin(source["data"][a], FULL_SCALE).any():
                    sat |= 1 << a
        outputs[u] = dict(valid=sample, mismatch=mismatch, sat=sat, pidx=pidx, data=data)
        if sample:
            pidx = (pidx + 1) % (1 << PIDX_W)
    return outputs


def signed12(value):
    value &= 0xFFF
    return value - 0x1000 if value & 0x800 else value


def parse(line):
    word = int(line, 16)
    valid = bool(word & 1)
    pidx = (word >> 4) & 0x7FFF
    mismatch = bool(word >> (4 + PIDX_W) & 1)
    sat = (word >> (5 + PIDX_W)) & ((1 << NUM_ANT) - 1)
    base = 5 + PIDX_W + NUM_ANT
    data = np.zeros((NUM_ANT, 2, 2), dtype=np.int64)
    for a in range(NUM_ANT):
        for j in range(2):
            field = word >> (base + a * PAIR_W + j * 24)
            data[a, j] = (signed12(field), signed12(field >> 12))
    return valid, pidx, mismatch, sat, data


async def run(dut, name, cycles):
    directory = Path(os.environ["CK_BUILD_DIR"])
    (directory / "input.in").write_text("\n".join(pack(c) for c in cycles) + "\n")
    dut._log.info("%s: %d cycles, %d antennas", name, len(cycles), NUM_ANT)
    dut.start.value = 0
    await Timer(1, "ns")
    dut.start.value = 1
    await RisingEdge(dut.done)
    dut.start.value = 0
    lines = (directory / "input.out").read_text().split()
    expected = reference(cycles)
    counts = dict(pairs=0, mismatches=0, saturations=0)
    for u in range(3, len(cycles)):
        line = lines[u]
        assert "x" not in line[-1].lower(), f"{name}: smp_valid unknown in cycle {u}"
        want = expected[u]
        valid, pidx, mismatch, sat, data = parse(line.replace("x", "0").replace("X", "0"))
        assert valid == want["valid"], f"{name}: smp_valid {valid} in cycle {u}, expected {want['valid']}"
        assert mismatch == want["mismatch"], f"{name}: valid_mismatch {mismatch} in cycle {u}"
        assert sat == want["sat"], f"{name}: sat_strobe {sat:#x} in cycle {u}, expected {want['sat']:#x}"
        if valid:
            assert "x" not in line.lower(), f"{name}: unknown output bits with smp_valid in cycle {u}"
            assert pidx == want["pidx"], f"{name}: pair index {pidx} in cycle {u}, expected {want['pidx']}"
            assert np.array_equal(data, want["data"]), f"{name}: data in cycle {u}"
        counts["pairs"] += valid
        counts["mismatches"] += mismatch
        counts["saturations"] += bin(sat).count("1")
    dut._log.info("%s: %d pairs, %d mismatches, %d saturation strobes match", name,
                  counts["pairs"], counts["mismatches"], counts["saturations"])
    # One antenna can never disagree with itself
    assert counts["pairs"] > 100 and counts["saturations"] > 0, f"{name}: stimulus too thin"
    assert counts["mismatches"] > 0 or NUM_ANT == 1, f"{name}: no valid disagreement exercised"


@cocotb.test()
async def random_traffic(dut):
    """Random valids, masks, enable changes and full-scale samples."""
    await run(dut, "random", make_cycles(21, 3000))


@cocotb.test()
async def mask_switch_at_rearm(dut):
    """A re-arm switches the mask at the pair two after its resume pair, whatever the gaps around it."""
    cycles = make_switch_cycles(23, 3000)
    switches = sum(c["rearm"] for c in cycles)
    dut._log.info("mask switch: %d re-arms with gaps in the cycles around each", switches)
    assert switches >= 20, f"mask switch: only {switches} re-arms"
    await run(dut, "mask switch", cycles)


@cocotb.test()
async def reset_in_traffic(dut):
    """Resets in mid-traffic restart the pair count, with traffic in the first cycle after each."""
    await run(dut, "reset", make_cycles(22, 2000, reset_at=(0, 500, 1203, 1206)))
