#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs)."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.csv"
SHARES = ROOT / "dv" / "mutants" / "shares.csv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.csv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.csv"
KNOWN_SURVIVORS = ROOT / "dv" / "mutants" / "known_survivors.csv"
MAX_WAIVERS = 2
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-ge", r"(?<![<\s])\s<\s(?![<=])", " >= "),
    ("gt-to-le", r"(?<![->\s])\s>\s(?![>=])", " <= "),
    ("ge-to-gt", r"\s>=\s", " > "),
    ("plus-to-minus", r"(?<![+'])\s\+\s(?![+:])", " - "),
    ("minus-to-plus", r"(?<![-'])\s-\s(?![-:])", " + "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("fill-one-to-zero", r"'1\b", "'0"),
    ("fill-zero-to-one", r"'0\b", "'1"),
    ("not-dropped", r"!(?!=)", ""),
    ("invert-dropped", r"~(?!\^)", ""),
    ("shift-arith-to-logic", r">>>", ">>"),
    ("xor-to-or", r"\s\^\s", " | "),
]

# Reset conditions, generate selections and properties are not drawn: flipping a
# reset fails every test at once and a generate choice changes the structure.
NOT_LOGIC = re.compile(r"rst_n|: g_|\|->|\|=>|\$error|\$fatal")

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|done|last|first|count|enable|start|pending|full|empty|busy|"
    r"arm|slot|pkt|issue|drop|commit|error|ovf|strobe|req|ack)\w*",
    re.IGNORECASE,
)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|typedef|assert|"
                  r"cover|assume|property|endproperty|\$|function|endfunction|end\b|begin\b|else\b)")


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE, newline="") as handle:
        return list(csv.DictReader(handle))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def read_waivers():
    if not WAIVERS.exists():
        return {}
    with open(WAIVERS, newline="") as handle:
        return {row["id"]: row["reason"] for row in csv.DictReader(handle)}


def read_known_survivors():
    if not KNOWN_SURVIVORS.exists():
        return {}
    with open(KNOWN_SURVIVORS, newline="") as handle:
        return {row["id"]: row["reason"] for row in csv.DictReader(handle)}


def read_equivalent():
    if not EQUIVALENT.exists():
        return {}
    with open(EQUIVALENT, newline="") as handle:
        return {row["id"]: row["proof"] for row in csv.DictReader(handle)}


def prove(row, proof):
    result = subprocess.run(["bash", "-c", proof], cwd=ROOT, capture_output=True, text=True, timeout=1800)
    return row, "proved equivalent" if result.returncode == 0 else "proof failed", result.stdout + result.stderr


def read_shares():
    with open(SHARES, newline="") as handle:
        return {row["unit"]: row for row in csv.DictReader(handle)}


def candidate_lines(files):
    found = []
    for name in files:
        in_assertions = False
        for number, text in enumerate((ROOT / name).read_text().splitlines(), start=1):
            if re.match(r"^\s*//\s*Assertions", text) or "assert property" in text:
                in_assertions = True
            if in_assertions or SKIP.match(text) or NOT_LOGIC.search(text):
                continue
            for operator, pattern, replacement in OPERATORS:
                match = re.search(pattern, text.split("//")[0])
                if match:
                    new = text[: match.start()] + replacement + text[match.end():]
                    kind = "control" if CONTROL_WORDS.search(text) else "datapath"
                    found.append((name, number, kind, operator, text, new))
                    break
    return found


def draw(args):
    shares = read_shares()
    share = shares[args.unit]
    rows = read_table()
    if any(row["unit"] == args.unit for row in rows):
        print(f"mutants: {args.unit} already drawn; later draws only add rows with --add")
        if not args.add:
            return 0
    files = share["files"].split()
    lines = candidate_lines(files)
    count = args.add or int(share["count"])
    control = [line for line in lines if line[2] == "control"]
    datapath = [line for line in lines if line[2] == "datapath"]

    # Draw line numbers once with shuf, half of them in control logic
    def shuffled(pool, seed):
        if not pool:
            return []
        listing = "\n".join(str(index) for index in range(len(pool))) + "\n"
        source = f"--random-source=<(yes {seed})"
        output = subprocess.run(
            ["bash", "-c", f"shuf {source}"], input=listing, capture_output=True, text=True, check=True
        ).stdout.split()
        return [pool[int(index)] for index in output]

    seed = f"{args.unit}-{len(rows)}"
    control_pick = shuffled(control, seed + "-control")[: (count + 1) // 2]
    datapath_pick = shuffled(datapath, seed + "-datapath")[: count - len(control_pick)]
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for name, number, kind, operator, old, new in control_pick + datapath_pick:
        rows.append(
            {
                "id": str(next_id),
                "unit": args.unit,
                "file": name,
                "line": str(number),
                "kind": kind,
                "operator": operator,
                "old": old.strip(),
                "new": new.strip(),
                "test": share["test"],
            }
        )
        next_id += 1
    write_table(rows)
    print(f"mutants: drew {len(control_pick) + len(datapath_pick)} rows for {args.unit}")
    return 0


def mutated_text(row, source):
    """Text of source with the row's fault applied, or None when its line is gone."""
    lines = Path(source).read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a line that moved: the same text standing exactly once
        places = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(places) != 1:
            return None
        index = places[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    return "".join(lines)


def apply(row, tree):
    path = tree / row["file"]
    text = mutated_text(row, path)
    if text is None:
        return False
    path.write_text(text)
    return True


def run_one(row):
    tree = Path(tempfile.mkdtemp(prefix=f"mutant{row['id']}-"))
    try:
        shutil.copytree(ROOT, tree, dirs_exist_ok=True, ignore=shutil.ignore_patterns("build", ".git"))
        if not apply(row, tree):
            return row, "line gone", ""
        build = tree / "build"
        result = subprocess.run(
            ["make", row["test"], f"BUILD={build}"], cwd=tree, capture_output=True, text=True, timeout=1800
        )
        log = result.stdout + result.stderr
        if result.returncode == 0:
            return row, "survived", log
        if "sim: " in log and re.search(r"\d+ passed, [1-9]\d* failed", log):
            return row, "killed", log
        return row, "no verdict", log
    finally:
        shutil.rmtree(tree, ignore_errors=True)


def run(args):
    rows = read_table()
    shares = read_shares()
    active = [unit for unit, share in shares.items() if share["in_ci"] == "yes"]
    rows = [row for row in rows if row["unit"] in active]
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    if args.row:
        rows = [row for row in rows if row["id"] in args.row]
    waivers = read_waivers()
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
        return 1
    for row in rows:
        if row["id"] in waivers:
            print(f"mutants: {row['id']} {row['unit']} {row['file']}:{row['line']}: waived, {waivers[row['id']]}")
    rows = [row for row in rows if row["id"] not in waivers]
    equivalent = read_equivalent()
    proofs = [(row, equivalent[row["id"]]) for row in rows if row["id"] in equivalent]
    rows = [row for row in rows if row["id"] not in equivalent]
    known = read_known_survivors()
    killed = survived = not_run = proved = listed = 0
    jobs = max(1, (os.cpu_count() or 2) // 2)
    print(f"mutants: running {len(rows)} deliberate test bugs of units {' '.join(active)}", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, verdict, log in pool.map(lambda item: prove(*item), proofs):
            print(f"mutants: {row['id']} {row['unit']} {row['file']}:{row['line']}: {verdict}", flush=True)
            if verdict == "proved equivalent":
                proved += 1
            else:
                not_run += 1
                print(log[-3000:])
        for row, verdict, log in pool.map(run_one, rows):
            print(f"mutants: {row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: {verdict}",
                  flush=True)
            if verdict == "killed":
                killed += 1
            elif verdict == "survived" and row["id"] in known:
                print(f"mutants: {row['id']} survives, listed in the known issues: {known[row['id']]}")
                listed += 1
            elif verdict == "survived":
                survived += 1
            else:
                not_run += 1
                print(log[-3000:])
    print(f"mutants: {proved} proved equivalent, {listed} known survivors")
    print(f"mutants: {killed} killed, {survived} survived, {not_run} not run")
    return 0 if survived == 0 and not_run == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--add", type=int, default=0)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--unit", action="append", help="run only the rows of this unit")
    run_parser.add_argument("--row", action="append", help="run only the row with this id")
    args = parser.parse_args()
    sys.exit(draw(args) if args.command == "draw" else run(args))


if __name__ == "__main__":
    main()
