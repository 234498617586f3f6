#!/usr/bin/env python3
"""Equivalence proof for the mutant that resets low_valid to one"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "scripts"))
import mutants  # noqa: E402

MUTANT_ID = "30"
FILE_LIST = ROOT / "rtl" / "ck_ofdm_rx_small.f"
SUM_FILE = ROOT / "rtl" / "ck_timing_sum.sv"
TIMING_FILE = ROOT / "rtl" / "ck_timing.sv"
UNMATCHED = ["u_sum.low_valid"]


def log(message):
    print(f"prove_low_valid_reset: {message}", flush=True)


def mutant_row():
    for row in mutants.read_table():
        if row["id"] == MUTANT_ID:
            return row
    raise SystemExit(f"mutant {MUTANT_ID} is not in the table")


def replace_once(text, old, new, what):
    if text.count(old) != 1:
        raise SystemExit(f"{what}: '{old.strip()}' does not stand exactly once")
    return text.replace(old, new)


def write_gate(row, build):
    """Write the mutated sum and a timing unit that instantiates it, both renamed."""
    text = mutants.mutated_text(row, ROOT / row["file"])
    if text is None:
        raise SystemExit(f"{row['file']} no longer holds '{row['old']}'")
    text = replace_once(text, "module ck_timing_sum\n", "module ck_timing_sum_gate\n", row["file"])
    sum_gate = build / "ck_timing_sum_gate.sv"
    sum_gate.write_text(text)

    text = TIMING_FILE.read_text()
    text = replace_once(text, "module ck_timing\n", "module ck_timing_gate\n", "rtl/ck_timing.sv")
    text = replace_once(text, "  ck_timing_sum #(\n", "  ck_timing_sum_gate #(\n", "rtl/ck_timing.sv")
    timing_gate = build / "ck_timing_gate.sv"
    timing_gate.write_text(text)
    return [sum_gate, timing_gate]


def read_file_list():
    defines = []
    files = []
    for word in FILE_LIST.read_text().split():
        if word.startswith("+define+"):
            defines.append(f"-D{word[len('+define+'):]}")
        elif not word.startswith(("+", "-")):
            files.append(ROOT / word)
    return defines, files


def list_modules(build, read_command):
    listing = build / "modules.txt"
    script = build / "list.ys"
    script.write_text(f"{read_command}\ntee -q -o {listing.name} ls\n")
    result = subprocess.run(["yosys", "-q", "-s", script.name], cwd=build, capture_output=True, text=True)
    if result.returncode != 0 or not listing.exists():
        log(result.stdout[-2000:] + result.stderr[-2000:])
        raise SystemExit("the design did not elaborate")
    return [line.strip() for line in listing.read_text().splitlines() if line.startswith("  ")]


def write_script(build, read_command, modules):
    # Give the gate the gold copies of every unit the mutant leaves alone
    # Both sides read the same source text for them, so sharing one instance is exact
    # and keeps the correlator and power units out of the proof.
    shared = []
    for name in modules:
        if "$ck_timing_gate." in name and not name.startswith("ck_timing_sum"):
            gold = name.replace("$ck_timing_gate.", "$ck_timing.")
            if gold not in modules:
                raise SystemExit(f"no gold counterpart of {name}")
            shared.append(f"chtype -map {name} {gold}")
    kept = [name for name in modules if "$" in name and not name.startswith("ck_timing_sum")]
    if not shared or not any(name.startswith("ck_timing_sum_gate$") for name in modules):
        raise SystemExit("the gate hierarchy is not as expected")

    blacklist = build / "unmatched.txt"
    blacklist.write_text("\n".join(UNMATCHED) + "\n")
    lines = [read_command, "proc"]
    lines += shared
    lines += [f"setattr -mod -set keep_hierarchy 1 {name}" for name in kept]
    lines += [
        "setattr -mod -unset top *",
        "flatten",
        "async2sync",
        "opt_clean",
        f"equiv_make -blacklist {blacklist.name} ck_timing ck_timing_gate equiv",
        "hierarchy -top equiv",
        "equiv_struct",
        "equiv_simple -seq 3",
        "equiv_status -assert",
    ]
    script = build / "prove.ys"
    script.write_text("\n".join(lines) + "\n")
    return script


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default=str(ROOT / "build" / "proofs" / "timing_sum_low_valid"))
    args = parser.parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    # Prepare the two sides
    row = mutant_row()
    log(f"mutant {row['id']}: {row['file']}:{row['line']} '{row['old']}' -> '{row['new']}'")
    if (ROOT / row["file"]).resolve() != SUM_FILE.resolve():
        raise SystemExit(f"mutant {MUTANT_ID} is no longer in {SUM_FILE.name}")
    defines, files = read_file_list()
    gate_files = write_gate(row, build)
    sources = " ".join(str(path) for path in files + gate_files)
    read_command = (
        f"read_slang {' '.join(defines)} --ignore-assertions --keep-hierarchy {sources} "
        "--top ck_timing --top ck_timing_gate"
    )

    # Elaborate both timing units and write the proof script
    log("elaborating the timing unit with and without the mutant")
    modules = list_modules(build, read_command)
    script = write_script(build, read_command, modules)

    # Prove every matched signal equal, the unmatched low_valid apart
    log(f"running the equivalence proof in {build}")
    result = subprocess.run(["yosys", "-q", "-l", "prove.log", "-s", script.name], cwd=build,
                            capture_output=True, text=True)
    text = (build / "prove.log").read_text(errors="replace") if (build / "prove.log").exists() else ""
    counts = re.findall(r"Of those cells (\d+) are proven and (\d+) are unproven", text)
    if result.returncode != 0 or "Equivalence successfully proven!" not in text or not counts:
        log(result.stderr[-2000:])
        log(f"FAIL: yosys returned {result.returncode}, see {build / 'prove.log'}")
        return 1
    proven, unproven = (int(value) for value in counts[-1])
    if unproven != 0 or proven == 0:
        log(f"FAIL: {proven} signals proven, {unproven} unproven")
        return 1
    log(f"PASS: {proven} matched signals equal, the mutant is equivalent to the design")
    return 0


if __name__ == "__main__":
    sys.exit(main())
