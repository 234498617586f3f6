#!/usr/bin/env python3
"""Equivalence proof for the mutant that resets hold_slope_q to all ones.

Reason: hold_slope_q is read only while hold_valid_q is set, and every cycle
that sets hold_valid_q also loads hold_slope_q, so its reset value never
reaches an output.
"""

import argparse
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "scripts"))
import mutants  # noqa: E402
MUTANT_ID = "14"


def log(message):
    print(f"prove_hold_slope_reset: {message}", flush=True)


def mutant_row():
    for row in mutants.read_table():
        if row["id"] == MUTANT_ID:
            return row
    raise SystemExit(f"mutant {MUTANT_ID} is not in the table")


def write_gate(row, path):
    text = mutants.mutated_text(row, ROOT / row["file"])
    if text is None:
        raise SystemExit(f"{row['file']} no longer holds '{row['old']}'")
    path.write_text(text)


def write_lane_box(path):
    """The lanes are identical on both sides, so they enter the proof as a
    black box with the real port list."""
    text = (ROOT / "rtl" / "ck_equalize_lane.sv").read_text()
    start = text.index("module ck_equalize_lane")
    end = text.index(");", start) + 2
    path.write_text("(* blackbox *)\n" + text[start:end] + "\nendmodule\n")


def write_config(path, gold, gate, lane_box):
    package = f'{ROOT / "rtl" / "ck_pkg.sv"} {ROOT / "rtl" / "ck_arith_pkg.sv"}'
    path.write_text(
        f"""[gold]
read_slang --ignore-assertions --top ck_equalize {package} {lane_box} {gold}
prep -top ck_equalize

[gate]
read_slang --ignore-assertions --top ck_equalize {package} {lane_box} {gate}
prep -top ck_equalize

# Keep the held result and its selection inside the partitions that reach the pass registers
[match *]
gold-nomatch hold_*
gold-nomatch pick_*
gate-nomatch hold_*
gate-nomatch pick_*

[strategy pdr]
use sby
engine abc pdr
apply ck_equalize.slope_q
apply ck_equalize.phase_q

[strategy sat]
use sat
depth 5
noapply ck_equalize.slope_q
noapply ck_equalize.phase_q
"""
    )


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default=str(ROOT / "build" / "proofs" / "equalize_hold_slope"))
    args = parser.parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    # Prepare the mutated copy, the lane box and the configuration
    row = mutant_row()
    log(f"mutant {row['id']}: {row['file']}:{row['line']} '{row['old']}' -> '{row['new']}'")
    gate = build / "ck_equalize_mutant.sv"
    lane_box = build / "ck_equalize_lane_box.sv"
    config = build / "hold_slope_reset.eqy"
    write_gate(row, gate)
    write_lane_box(lane_box)
    write_config(config, ROOT / row["file"], gate, lane_box)

    # Run the proof and read its verdict
    log(f"running eqy in {build}")
    result = subprocess.run(["eqy", "-f", config.name], cwd=build, capture_output=True, text=True)
    (build / "eqy.log").write_text(result.stdout + result.stderr)
    verdict = [line for line in result.stdout.splitlines() if "DONE" in line]
    for line in result.stdout.splitlines():
        if "slope_q" in line or "phase_q" in line or "Failed" in line:
            log(line.split("] ", 1)[-1])
    if result.returncode != 0 or not verdict or "PASS" not in verdict[-1]:
        log(f"FAIL: eqy returned {result.returncode}, {verdict[-1] if verdict else 'no verdict'}")
        return 1
    log("PASS: the mutant is equivalent to the design")
    return 0


if __name__ == "__main__":
    sys.exit(main())
