#!/usr/bin/env python3
"""Target figures measured through the top level."""

import json
import sys
from pathlib import Path

TARGET_TIMING = 0.99
TARGET_RESIDUAL_KHZ = 44.9


def load(folder, name):
    path = Path(folder) / name
    if not path.exists():
        print(f"cannot compute: no {path}, the simulation did not finish", flush=True)
        sys.exit(1)
    return json.loads(path.read_text())


def identity(identical, total, problems):
    met = identical == total and not problems
    print(f"identity with the model: {identical} of {total} packets identical, "
          f"{len(problems)} differences: {'PASS' if met else 'FAIL'}")
    for problem in problems[:10]:
        print(f"  {problem}")
    return met


def timing(folders):
    totals = {}
    model = {}
    packets = identical = 0
    problems = []
    for folder in folders:
        summary = load(folder, "timing_summary.json")
        problems += summary["problems"]
        for profile, figures in summary["profiles"].items():
            packets += figures["packets"]
            identical += figures["identical"]
            for kind, count in figures["rtl"].items():
                totals[kind] = totals.get(kind, 0) + count
            for kind, count in figures["model"].items():
                model[kind] = model.get(kind, 0) + count
            share = figures["rtl"]["inside"] / figures["packets"]
            print(f"timing ({profile}, through the RTL): {figures['rtl']['inside']} of {figures['packets']} "
                  f"({100 * share:.1f}%) inside the ISI-free prefix, outcomes {figures['rtl']}")
    if packets == 0:
        print("cannot compute: no packets")
        return False
    share = totals["inside"] / packets
    print(f"timing figure (through the RTL): {totals['inside']} of {packets} packets ({100 * share:.1f}%) inside the "
          f"ISI-free prefix, outcomes {totals}; the model's decisions give {model['inside']}; target at least "
          f"{100 * TARGET_TIMING:.0f}%: {'meets target' if share >= TARGET_TIMING else 'MISSES target'}")
    return identity(identical, packets, problems)


def frequency(folders):
    met = True
    for folder in folders:
        summary = load(folder, "frequency_summary.json")
        for line in summary["lines"]:
            print(line)
        met &= identity(summary["identical"], summary["offsets"], summary["problems"])
    return met


def sampling(folders):
    met = True
    for folder in folders:
        summary = load(folder, "sampling_summary.json")
        for ppm, figures in summary["figures"].items():
            evm = "none" if figures["evm_db"] is None else f"{figures['evm_db']:.2f} dB"
            print(f"sampling ({float(ppm):g} ppm, {summary['symbols']} symbols, through the RTL): EVM {evm}, slips "
                  f"late {figures['late']} early {figures['early']}, model slips {figures['model_slips']}")
        if "added_db" in summary:
            print(f"sampling figure (through the RTL): added EVM {summary['added_db']:.2f} dB at 40 ppm and 20 dB, "
                  f"one packet")
        packets = len(summary["figures"])
        met &= identity(packets if not summary["problems"] else 0, packets, summary["problems"])
    return met


def main():
    if len(sys.argv) < 3 or sys.argv[1] not in ("timing", "frequency", "sampling"):
        print("usage: top_targets_report.py timing|frequency|sampling FOLDER...")
        sys.exit(2)
    report = {"timing": timing, "frequency": frequency, "sampling": sampling}[sys.argv[1]]
    sys.exit(0 if report(sys.argv[2:]) else 1)


if __name__ == "__main__":
    main()
