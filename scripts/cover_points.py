#!/usr/bin/env python3
"""Cover point merge and report"""

import argparse
import json
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

from known_failures import read_known_failures

ROOT = Path(__file__).resolve().parent.parent
COVER_FILE = "cover_points.txt"
HEADER = re.compile(r"^# cover points of ck_ofdm_rx, (\d+) antennas$")
POINT = re.compile(r"^([A-Z][A-Z0-9_]*) (\d+)$")
SOURCES = ["rtl/*.sv", "dv/top/ck_ofdm_rx_cover.sv"]


class CoverError(Exception):
    pass


def parse_args():
    parser = argparse.ArgumentParser(description="Merge the top level's cover point counts over both simulators")
    parser.add_argument("--coverage", default="build/coverage", help="Verilator coverage build folder")
    parser.add_argument("--sim", default="build/sim", help="build folder of the simulator's runs")
    parser.add_argument("--sim-run", action="append", default=[], help="a simulator run to merge, by name")
    parser.add_argument("--waivers", default="dv/top/cover_waivers.txt", help="points waived, with reasons")
    parser.add_argument("--builds", default="1,4", help="antenna counts that must each have a run")
    return parser.parse_args()


def log(message):
    print(f"cover: {message}", flush=True)


def read_counts(path):
    # Read one run's counts: the header names the build, then one point a line
    lines = path.read_text().splitlines()
    if not lines:
        raise CoverError(f"{path} is empty")
    header = HEADER.match(lines[0])
    if header is None:
        raise CoverError(f"{path}:1: unparsed header")
    counts = {}
    for number, line in enumerate(lines[1:], 2):
        match = POINT.match(line)
        if match is None:
            raise CoverError(f"{path}:{number}: unparsed line")
        counts[match.group(1)] = int(match.group(2))
    if not counts:
        raise CoverError(f"{path} lists no point")
    return int(header.group(1)), counts


def run_passed(folder):
    # A run counts only if its results file exists and every case passed or is a listed known failure
    results = folder / "results.xml"
    if not results.exists():
        return False
    known = read_known_failures()
    for case in ET.parse(results).getroot().iter("testcase"):
        bad = any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))
        if bad and f"{folder.name}.{case.get('name')}" not in known:
            return False
    return True


def newest_source():
    return max(path.stat().st_mtime for pattern in SOURCES for path in ROOT.glob(pattern))


def collect(args):
    runs = []

    # Verilator runs of the tests that passed
    record = Path(args.coverage) / "passed.json"
    if not record.exists():
        raise CoverError(f"{record} is missing: the Verilator coverage run has not finished")
    for name in json.loads(record.read_text()):
        path = Path(args.coverage) / "sim" / name / COVER_FILE
        if path.exists():
            runs.append(("verilator", name, path))

    # Simulator runs named on the command line, which must be fresh and must have passed
    newest = newest_source()
    for name in args.sim_run:
        folder = Path(args.sim) / name
        path = folder / COVER_FILE
        if not path.exists():
            raise CoverError(f"no cover counts from the simulator run {name} ({path})")
        if path.stat().st_mtime < newest:
            raise CoverError(f"the cover counts of {name} are older than the sources: run it again")
        if not run_passed(folder):
            log(f"simulator run {name} failed, its counts are left out")
            continue
        runs.append(("simulator", name, path))
    return runs


def read_waivers(path):
    waivers = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        name, separator, reason = line.partition(" | ")
        if not separator or not name.strip() or not reason.strip():
            raise CoverError(f"{path}:{number}: expected 'POINT | reason'")
        waivers[name.strip()] = reason.strip()
    return waivers


def line_branch_figures(coverage):
    summary = Path(coverage) / "summary.json"
    if not summary.exists():
        raise CoverError(f"{summary} is missing: the line and branch report did not finish")
    total = json.loads(summary.read_text())["total"]
    lines = 100.0 * total["lines"][0] / total["lines"][1] if total["lines"][1] else 100.0
    branches = 100.0 * total["branches"][0] / total["branches"][1] if total["branches"][1] else 100.0
    return lines, branches, total["met"]


def main():
    args = parse_args()
    try:
        lines, branches, met = line_branch_figures(args.coverage)
        runs = collect(args)
        waivers = read_waivers(args.waivers)
    except (CoverError, OSError, ValueError, KeyError) as error:
        log(str(error))
        print("coverage target MISSED: no cover point report")
        sys.exit(1)

    # Add up each point per build, and require a run of every build
    merged = {}
    builds = {}
    errors = []
    for simulator, name, path in runs:
        try:
            antennas, counts = read_counts(path)
        except CoverError as error:
            errors.append(str(error))
            continue
        builds.setdefault(antennas, []).append(f"{simulator}:{name}")
        for point, count in counts.items():
            merged.setdefault(point, {}).setdefault(antennas, 0)
            merged[point][antennas] += count
    wanted = [int(word) for word in args.builds.split(",") if word]
    for antennas in wanted:
        if antennas not in builds:
            errors.append(f"no passing run of the {antennas}-antenna build")
    for point in waivers:
        if point not in merged:
            errors.append(f"waived point {point} is not a cover point")
    log(f"merged {len(runs)} runs: " + ", ".join(f"{len(names)} of the {antennas}-antenna build"
                                                  for antennas, names in sorted(builds.items())))

    # Print the table
    columns = sorted(builds)
    print(f"{'point':30s} " + " ".join(f"{f'{antennas} ant':>10s}" for antennas in columns) + "  result")
    hit = waived = 0
    missed = []
    for point in merged:
        total = sum(merged[point].values())
        cells = " ".join(f"{merged[point][a]:10d}" if a in merged[point] else f"{'-':>10s}" for a in columns)
        if total:
            result = "hit"
            hit += 1
            if point in waivers:
                result = "hit, waiver no longer needed"
        elif point in waivers:
            result = f"waived: {waivers[point]}"
            waived += 1
        else:
            result = "MISSED"
            missed.append(point)
        print(f"{point:30s} {cells}  {result}")

    for error in errors:
        log(error)
    if missed:
        log(f"never hit and not waived: {', '.join(missed)}")
    ok = met and not missed and not errors
    print(f"coverage target {'met' if ok else 'MISSED'}: lines {lines:.1f}%, branches {branches:.1f}%, "
          f"cover points {hit} of {len(merged)} hit, {waived} waived")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
