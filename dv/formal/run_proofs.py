#!/usr/bin/env python3
"""Run the formal proofs of the receiver and report each property."""

import argparse
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PACKAGE = ROOT / "rtl" / "ck_pkg.sv"


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("sby", nargs="+", help=".sby files to run")
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per task")
    parser.add_argument("--task", action="append", default=[], help="run only these tasks")
    return parser.parse_args()


def package_sizes(sby_text):
    # Read the package overrides from the "# package:" and "# package-text:" lines
    sizes = {}
    texts = []
    for line in sby_text.splitlines():
        match = re.match(r"#\s*package:\s*(.*)", line)
        if match:
            for item in match.group(1).split():
                name, value = item.split("=")
                sizes[name] = value
        match = re.match(r"#\s*package-text:\s*(.*?)\s*=>\s*(.*)", line)
        if match:
            texts.append((match.group(1), match.group(2)))
    return sizes, texts


def write_package(path, sizes, texts):
    text = PACKAGE.read_text()
    for name, value in sizes.items():
        pattern = re.compile(rf"(localparam int unsigned {name} = )[^;]+;")
        text, count = pattern.subn(rf"\g<1>{value};", text)
        if count != 1:
            raise RuntimeError(f"package constant {name} not found exactly once")
    for old, new in texts:
        if text.count(old) != 1:
            raise RuntimeError(f"package text '{old}' not found exactly once")
        text = text.replace(old, new)
    path.write_text(text)


def task_names(sby_file):
    output = subprocess.run(
        ["sby", "--dumptasks", str(sby_file)], cwd=ROOT, capture_output=True, text=True, check=True
    ).stdout
    return [name for name in output.split() if name]


def task_mode(sby_file, task):
    output = subprocess.run(
        ["sby", "--dumpcfg", str(sby_file), task], cwd=ROOT, capture_output=True, text=True,
        check=True,
    ).stdout
    mode = re.search(r"^mode\s+(\w+)", output, re.M)
    depth = re.search(r"^depth\s+(\d+)", output, re.M)
    return (mode.group(1) if mode else "?"), (int(depth.group(1)) if depth else 0)


def run_task(sby_file, task, build, timeout):
    name = f"{sby_file.stem}_{task}"
    work = build / name
    sizes, texts = package_sizes(sby_file.read_text())
    mode, depth = task_mode(sby_file, task)
    setup = subprocess.run(
        ["sby", "--setup", "-f", "-d", str(work), str(sby_file), task],
        cwd=ROOT, capture_output=True, text=True,
    )
    if setup.returncode != 0:
        return name, mode, depth, "ERROR", 0.0, setup.stdout + setup.stderr
    try:
        write_package(work / "src" / "ck_pkg_formal.sv", sizes, texts)
    except RuntimeError as error:
        return name, mode, depth, "ERROR", 0.0, str(error)
    print(f"formal: {name}: running ({mode})", flush=True)
    start = time.monotonic()
    # Stop the whole solver group on a time-out, or its engines keep running
    proc = subprocess.Popen(
        ["sby", str(work)], cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
        text=True, start_new_session=True,
    )
    try:
        log, _ = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return name, mode, depth, "TIMEOUT", time.monotonic() - start, ""
    seconds = time.monotonic() - start
    status_file = work / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    return name, mode, depth, status, seconds, log


def main():
    args = parse_args()
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    # Collect every task of every proof file
    jobs = []
    for item in args.sby:
        sby_file = Path(item).resolve()
        if not sby_file.exists():
            print(f"formal: {item}: no such file", file=sys.stderr)
            sys.exit(1)
        for task in task_names(sby_file):
            if not args.task or task in args.task:
                jobs.append((sby_file.relative_to(ROOT), task))
    if not jobs:
        print("formal: no proof to run", file=sys.stderr)
        sys.exit(1)

    # Run the tasks and report each as it ends
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_task, sby, task, build, args.timeout) for sby, task in jobs]
        for future in as_completed(futures):
            name, mode, depth, status, seconds, log = future.result()
            verdict = "proved" if mode == "prove" else f"bounded to depth {depth}"
            if status != "PASS":
                verdict = status.lower()
                failed = re.findall(r"failed assertion (\S+)", log)
                if failed:
                    verdict += " (" + ", ".join(sorted(set(failed))) + ")"
            print(f"formal: {name}: {status} {verdict} in {seconds:.0f} s", flush=True)
            results.append((name, status, verdict, seconds))

    # Write the summary and close with one count
    summary = build / "summary.txt"
    with open(summary, "w") as handle:
        for name, status, verdict, seconds in results:
            handle.write(f"{name} {status} {seconds:.0f}s {verdict}\n")
    passed = sum(1 for result in results if result[1] == "PASS")
    failed = len(results) - passed
    print(f"formal: {passed} passed, {failed} failed")
    sys.exit(0 if failed == 0 else 1)


if __name__ == "__main__":
    main()
