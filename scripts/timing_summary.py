#!/usr/bin/env python3
"""Summarize synthesis slack per unit from the endpoint report."""

import re
import sys
from collections import defaultdict
from pathlib import Path

LINE = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)(, from (\S+))?$")


def unit_of(endpoint):
    name = endpoint.split("/")[0]
    if "." not in name:
        return "(ports)"
    return re.sub(r"\[\d+\]$", "", name.split(".")[0])


def main():
    folder = Path(sys.argv[1])
    report = folder / "endpoints.rpt"
    if not report.exists():
        print(f"timing: {report} is missing")
        return 1
    worst = {}
    counts = defaultdict(int)
    for line in report.read_text().splitlines():
        if not line.strip():
            continue
        match = LINE.match(line)
        if not match:
            print(f"timing: unparsed line in {report}: {line}")
            return 1
        unit = unit_of(match.group(1))
        slack = float(match.group(2))
        counts[unit] += 1
        worst[unit] = min(worst.get(unit, slack), slack)
    if not worst:
        print(f"timing: no endpoints in {report}")
        return 1
    print(f"timing: {folder}")
    print(f"{'unit':24} {'endpoints':>10} {'worst slack (ps)':>18}")
    for unit in sorted(worst, key=lambda name: worst[name]):
        print(f"{unit:24} {counts[unit]:>10} {worst[unit]:>18.1f}")
    missed = [unit for unit, slack in worst.items() if slack < 0]
    if missed:
        print(f"timing: negative slack in {' '.join(sorted(missed))}")
        return 1
    print("timing: every endpoint meets the clock")
    return 0


if __name__ == "__main__":
    sys.exit(main())
