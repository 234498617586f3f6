#!/usr/bin/env python3
"""Simulator runner for the project's cocotb and plain SystemVerilog tests."""

import argparse
import os
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

sys.path.append(str(Path(__file__).resolve().parent.parent / "scripts"))

from known_failures import read_known_failures  # noqa: E402


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True, help="test name, used for the build folder")
    parser.add_argument("--top", required=True)
    parser.add_argument("-f", dest="filelists", action="append", default=[])
    parser.add_argument("--src", action="append", default=[])
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--incdir", action="append", default=[])
    parser.add_argument("--test-module", help="cocotb test module; plain SystemVerilog test when absent")
    parser.add_argument("--pythonpath", action="append", default=[])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random-state", type=int, help="start from a random two-state value with this seed")
    parser.add_argument("--random-state-module", default=None)
    parser.add_argument("--plusarg", action="append", default=[])
    parser.add_argument("--build", default="build")
    parser.add_argument("--env", action="append", default=[], help="NAME=VALUE for the test")
    return parser.parse_args()


def require(tool):
    path = shutil.which(tool)
    if path is None:
        print(f"sim: {tool} not found on PATH", file=sys.stderr)
        sys.exit(2)
    return path


def cocotb_environment(args, build_dir):
    import cocotb_tools.config as cocotb_config  # noqa: F401

    libpython = subprocess.check_output(["cocotb-config", "--libpython"], text=True).strip()
    entry = subprocess.check_output(
        [sys.executable, "-m", "cocotb_tools.config", "--pygpi-entry-point"], text=True
    ).strip()
    env = dict(os.environ)
    env.update(
        {
            "COCOTB_TEST_MODULES": args.test_module,
            "COCOTB_TOPLEVEL": args.top,
            "TOPLEVEL_LANG": "verilog",
            "PYGPI_PYTHON_BIN": sys.executable,
            "GPI_USERS": f"{libpython};{entry}",
            "COCOTB_RESULTS_FILE": str(build_dir / "results.xml"),
            "COCOTB_RANDOM_SEED": str(args.seed),
            "CK_BUILD_DIR": str(build_dir),
            "PYTHONPATH": os.pathsep.join(
                [str(Path(p).resolve()) for p in args.pythonpath] + [env.get("PYTHONPATH", "")]
            ),
        }
    )
    return env


def read_results(name, path):
    if not path.exists():
        print(f"sim: no results file {path}", file=sys.stderr)
        return 0, 1, 0
    expected = read_known_failures()
    root = ET.parse(path).getroot()
    passed = failed = listed = 0
    for case in root.iter("testcase"):
        case_name = f"{name}.{case.get('name')}"
        bad = any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))
        if bad and case_name in expected:
            print(f"sim: {case_name}: fails, listed in the known issues")
            listed += 1
        elif bad:
            print(f"sim: {case_name}: FAILED")
            failed += 1
        else:
            if case_name in expected:
                print(f"sim: {case_name}: passes although listed in the known issues")
            passed += 1
    return passed, failed, listed


def main():
    args = parse_args()
    build_dir = Path(args.build).resolve() / args.name
    build_dir.mkdir(parents=True, exist_ok=True)
    results = build_dir / "results.xml"
    if results.exists():
        results.unlink()

    command = [require("poppy"), "sim", "--top", args.top, "--seed", str(args.seed)]
    command += ["--timescale", "1ns/1ps"]
    for filelist in args.filelists:
        command += ["-f", filelist]
    for define in args.define:
        command += [f"+define+{define}"]
    for incdir in args.incdir:
        command += [f"+incdir+{Path(incdir).resolve()}"]
    command += [str(Path(src).resolve()) for src in args.src]
    command += [f"+{plusarg}" for plusarg in args.plusarg]
    if args.random_state is not None:
        command += [f"--two-state=random:{args.random_state}"]
        if args.random_state_module:
            command += ["--two-state-module", args.random_state_module]

    env = dict(os.environ)
    env["CK_BUILD_DIR"] = str(build_dir)
    if args.test_module:
        env = cocotb_environment(args, build_dir)
        vpi = subprocess.check_output(
            ["cocotb-config", "--lib-name-path", "vpi", "icarus"], text=True
        ).strip()
        command += ["-vpi", vpi]
    for item in args.env:
        name, _, value = item.partition("=")
        env[name] = value

    print(f"sim: {args.name}: running", flush=True)
    log_path = build_dir / "sim.log"
    assertion_errors = 0
    with open(log_path, "w") as log:
        proc = subprocess.Popen(
            command, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True
        )
        for line in proc.stdout:
            log.write(line)
            sys.stdout.write(line)
            if line.startswith(("ERROR: ", "FATAL: ")):
                assertion_errors += 1
        status = proc.wait()

    # Fail a run whose design reported an error, because poppy's cocotb runs still exit 0
    if assertion_errors:
        print(f"sim: {args.name}: {assertion_errors} errors reported by the design's assertions", flush=True)
        status = status or 1

    listed = 0
    if args.test_module:
        passed, failed, listed = read_results(args.name, results)
        if status != 0:
            failed = max(failed, 1)
        if passed + failed + listed == 0:
            print(f"sim: {args.name}: no test ran", file=sys.stderr)
            failed = 1
    elif status == 0:
        passed, failed = 1, 0
    elif args.name in read_known_failures():
        print(f"sim: {args.name}: fails, listed in the known issues")
        passed, failed, listed = 0, 0, 1
    else:
        passed, failed = 0, 1

    print(f"sim: {args.name}: {passed} passed, {failed} failed, {listed} known", flush=True)
    sys.exit(0 if failed == 0 else 1)


if __name__ == "__main__":
    main()
