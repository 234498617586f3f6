#!/usr/bin/env python3
"""Coverage simulation of one test"""

import argparse
import fcntl
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

from known_failures import read_known_failures

ROOT = Path(__file__).resolve().parent.parent

MAKE_SETTINGS = ["VM_TRACE=0", "OPT_FAST=-O1", "OPT_SLOW=-O0"]

# Keep module boundaries: inlining the four-antenna receiver doubles its C++ and compile time.
VERILATOR_FLAGS = [
    "-fno-inline",
    "--coverage-line",
    "--coverage-user",
    "--assert",
    "--timing",
    "--timescale",
    "1ns/1ps",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
]


def parse_args(argv=None):
    parser = argparse.ArgumentParser(description="Run one test under Verilator with line coverage")

    # Same options as the project's simulation runner
    parser.add_argument("--name", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("-f", dest="filelists", action="append", default=[])
    parser.add_argument("--src", action="append", default=[])
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--incdir", action="append", default=[])
    parser.add_argument("--test-module")
    parser.add_argument("--pythonpath", action="append", default=[])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random-state", type=int)
    parser.add_argument("--random-state-module")
    parser.add_argument("--plusarg", action="append", default=[])
    parser.add_argument("--build", default="build/coverage/sim")
    parser.add_argument("--env", action="append", default=[])

    # Coverage flow options
    parser.add_argument("--models", default="build/coverage/models", help="folder of shared Verilator models")
    parser.add_argument("--runtime", help="folder that keeps the compiled Verilator runtime between models")
    parser.add_argument("--stage", choices=["all", "build", "run"], default="all")
    parser.add_argument(
        "--public",
        choices=["all", "testbench"],
        default="testbench",
        help="signals visible to cocotb: the whole design, or the testbench module only",
    )
    return parser.parse_args(argv)


def require(tool):
    path = shutil.which(tool)
    if path is None:
        print(f"coverage-sim: {tool} not found on PATH", file=sys.stderr)
        sys.exit(2)
    return path


def source_files(args):
    # Expand the file lists into the source files they name
    files = []
    pending = [Path(name) for name in args.filelists]
    while pending:
        filelist = pending.pop(0)
        words = filelist.read_text().split() if filelist.exists() else []
        index = 0
        while index < len(words):
            word = words[index]
            if word == "-f" and index + 1 < len(words):
                pending.append(Path(words[index + 1]))
                index += 1
            elif not word.startswith(("+", "-")):
                files.append(Path(word))
            index += 1
    return files + [Path(src) for src in args.src]


def forced_signals(args):
    # Find the testbench signals that the Python tests force
    names = set()
    for directory in args.pythonpath:
        for path in sorted(Path(directory).glob("*.py")):
            names.update(re.findall(r"\bdut\.(\w+)\.value\s*=\s*Force\(", path.read_text(errors="replace")))
    return sorted(names)


def model_key(args):
    # Tests that differ only in run-time settings share one model
    fields = {
        "top": args.top,
        "filelists": args.filelists,
        "src": [str(Path(src).resolve()) for src in args.src],
        "define": args.define,
        "incdir": [str(Path(incdir).resolve()) for incdir in args.incdir],
        "cocotb": bool(args.test_module),
        "public": args.public if args.test_module else "none",
        "forced": forced_signals(args) if args.test_module else [],
        "flags": VERILATOR_FLAGS,
    }
    digest = hashlib.sha1(json.dumps(fields, sort_keys=True).encode()).hexdigest()
    return f"{args.top}_{digest[:10]}"


def model_dir(args):
    return Path(args.models).resolve() / model_key(args)


def write_control_file(args, directory):
    lines = ["`verilator_config"]
    if args.test_module and args.public == "testbench":
        lines.append(f'public_flat_rw -module "{args.top}" -var "*"')
    if args.test_module:
        lines += [f'forceable -module "{args.top}" -var "{name}"' for name in forced_signals(args)]
    path = directory / "coverage.vlt"
    path.write_text("\n".join(lines) + "\n")
    return path


def cocotb_paths():
    import cocotb_tools.config as cocotb_config

    share = Path(cocotb_config.share_dir)
    libs = Path(cocotb_config.libs_dir)
    return share / "lib" / "verilator" / "verilator.cpp", libs


def verilate_command(args, directory, control):
    command = [require("verilator"), "--cc", "--exe", "--prefix", "Vtop", "-o", args.top]
    command += ["--top-module", args.top, "-Mdir", str(directory)]
    command += VERILATOR_FLAGS
    if args.test_module:
        main_cpp, libs = cocotb_paths()
        command += ["--vpi"]
        if args.public == "all":
            command += ["--public-flat-rw"]
        command += ["-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator"]
        command += [str(main_cpp)]
    else:
        command += ["--main"]
    command += [str(control)]
    for filelist in args.filelists:
        command += ["-f", filelist]
    command += [f"+define+{define}" for define in args.define]
    command += [f"+incdir+{Path(incdir).resolve()}" for incdir in args.incdir]
    command += [str(Path(src).resolve()) for src in args.src]
    return command


def run_logged(command, log_path, env=None, cwd=ROOT, append=False):
    with open(log_path, "a" if append else "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        proc = subprocess.run(command, cwd=cwd, env=env, stdout=log, stderr=subprocess.STDOUT)
    return proc.returncode


def print_errors(log_path, limit=20):
    shown = 0
    for line in Path(log_path).read_text(errors="replace").splitlines():
        if line.startswith("%Error") or ": error:" in line:
            print(f"coverage-sim:   {line}")
            shown += 1
            if shown == limit:
                break


def make_command(directory, goals=()):
    command = [require("make"), "-C", str(directory), "-f", "Vtop.mk", *MAKE_SETTINGS, *goals]
    if "jobserver-auth" not in os.environ.get("MAKEFLAGS", ""):
        command.insert(1, f"-j{os.cpu_count()}")
    return command


def make_lists(directory):
    # Read the switches and global object lists of a verilated model
    switches = []
    lists = {}
    current = None
    for line in (directory / "Vtop_classes.mk").read_text().splitlines():
        if line.startswith("VM_PARALLEL_BUILDS"):
            continue
        if line.startswith("VM_") and " = " in line:
            switches.append(line.strip())
        elif line.startswith("VM_") and line.rstrip().endswith("+= \\"):
            current = lists.setdefault(line.split()[0], [])
        elif current is not None and line.strip().rstrip("\\").strip():
            current.append(line.strip().rstrip("\\").strip())
        else:
            current = None
    return switches, lists.get("VM_GLOBAL_FAST", []) + lists.get("VM_GLOBAL_SLOW", [])


def reuse_runtime(args, directory, log_path):
    # Compile the Verilator runtime once for every model with the same switches
    # Copies get a new time stamp, because make rebuilds runtime objects older than Vtop.mk.
    switches, objects = make_lists(directory)
    flags = [line for line in (directory / "Vtop.mk").read_text().splitlines() if args.top not in line]
    digest = hashlib.sha1(json.dumps([switches, objects, flags, MAKE_SETTINGS]).encode()).hexdigest()[:10]
    cache = Path(args.runtime).resolve() / digest
    cache.mkdir(parents=True, exist_ok=True)
    targets = [f"{name}.o" for name in objects]
    with open(cache / "lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not (cache / "done").exists():
            print(f"coverage-sim: {args.name}: compiling the Verilator runtime {digest}", flush=True)
            if run_logged(make_command(directory, targets), log_path) != 0:
                print(f"coverage-sim: {args.name}: runtime compile failed, see {log_path}")
                print_errors(log_path)
                return False
            for target in targets:
                shutil.copyfile(directory / target, cache / target)
            (cache / "done").write_text("\n".join(targets) + "\n")
        else:
            for target in targets:
                shutil.copyfile(cache / target, directory / target)
    return True


def build(args):
    directory = model_dir(args)
    directory.mkdir(parents=True, exist_ok=True)
    stamp = directory / "build.done"
    if stamp.exists():
        stamp.unlink()

    # Verilate
    print(f"coverage-sim: {args.name}: verilating {directory.name}", flush=True)
    start = time.monotonic()
    control = write_control_file(args, directory)
    log_path = directory / "verilate.log"
    if run_logged(verilate_command(args, directory, control), log_path) != 0:
        print(f"coverage-sim: {args.name}: Verilator rejected the design, see {log_path}")
        print_errors(log_path)
        return False

    # Compile the C++ model
    # A jobserver in MAKEFLAGS shares the compile slots between models built at once.
    print(f"coverage-sim: {args.name}: compiling {directory.name}", flush=True)
    log_path = directory / "compile.log"
    if args.runtime and not reuse_runtime(args, directory, log_path):
        return False
    if run_logged(make_command(directory), log_path, append=True) != 0:
        print(f"coverage-sim: {args.name}: model compile failed, see {log_path}")
        print_errors(log_path)
        return False

    stamp.write_text(model_key(args) + "\n")
    print(f"coverage-sim: {args.name}: model ready in {time.monotonic() - start:.0f} s", flush=True)
    return True


def read_results(name, path):
    if not path.exists():
        print(f"coverage-sim: {name}: no results file {path}")
        return 0, 1, 0
    expected = read_known_failures()
    passed = failed = listed = 0
    for case in ET.parse(path).getroot().iter("testcase"):
        case_name = f"{name}.{case.get('name')}"
        bad = any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))
        if bad and case_name in expected:
            print(f"coverage-sim: {case_name}: fails, listed in the known issues")
            listed += 1
        elif bad:
            print(f"coverage-sim: {case_name}: FAILED")
            failed += 1
        else:
            passed += 1
    return passed, failed, listed


def run_plusargs(args, coverage_file):
    plusargs = [f"+{plusarg}" for plusarg in args.plusarg]
    plusargs.append(f"+verilator+coverage+file+{coverage_file}")

    # Start from random two-state values when the test asks for it
    # Verilator randomizes every variable without an initializer, not only those of the named module.
    if args.random_state is not None:
        plusargs += ["+verilator+rand+reset+2", f"+verilator+seed+{args.random_state}"]
    else:
        plusargs += [f"+verilator+seed+{args.seed}"]
    return plusargs


def run_cocotb(args, directory, build_dir, plusargs):
    from cocotb_tools.runner import get_runner

    # Pass the test's settings through the environment the runner copies
    for path in reversed(args.pythonpath):
        sys.path.insert(0, str(Path(path).resolve()))
    os.environ["CK_BUILD_DIR"] = str(build_dir)
    for item in args.env:
        name, _, value = item.partition("=")
        os.environ[name] = value

    results = build_dir / "results.xml"
    runner = get_runner("verilator")
    status = 0
    try:
        runner.test(
            test_module=args.test_module,
            hdl_toplevel=args.top,
            hdl_toplevel_lang="verilog",
            build_dir=directory,
            test_dir=ROOT,
            results_xml=str(results),
            seed=args.seed,
            plusargs=plusargs,
        )
    except SystemExit as stop:
        status = stop.code if isinstance(stop.code, int) else 1
    except RuntimeError as error:
        print(f"coverage-sim: {args.name}: {error}")
        status = 1
    sys.stdout.flush()

    passed, failed, listed = read_results(args.name, results)
    if status != 0:
        print(f"coverage-sim: {args.name}: simulator exited with {status}")
        failed = max(failed, 1)
    if passed + failed + listed == 0:
        print(f"coverage-sim: {args.name}: no test ran")
        failed = 1
    return passed, failed, listed


def run_plain(args, directory, build_dir, plusargs):
    env = dict(os.environ)
    env["CK_BUILD_DIR"] = str(build_dir)
    for item in args.env:
        name, _, value = item.partition("=")
        env[name] = value
    status = subprocess.run([str(directory / args.top)] + plusargs, cwd=ROOT, env=env).returncode
    if status == 0:
        return 1, 0, 0
    if args.name in read_known_failures():
        print(f"coverage-sim: {args.name}: fails, listed in the known issues")
        return 0, 0, 1
    return 0, 1, 0


def run(args):
    directory = model_dir(args)
    if not (directory / "build.done").exists():
        print(f"coverage-sim: {args.name}: model {directory.name} was not built")
        return False

    build_dir = Path(args.build).resolve() / args.name
    build_dir.mkdir(parents=True, exist_ok=True)
    coverage_file = build_dir / "coverage.dat"
    for stale in (coverage_file, build_dir / "results.xml"):
        if stale.exists():
            stale.unlink()

    print(f"coverage-sim: {args.name}: running", flush=True)
    plusargs = run_plusargs(args, coverage_file)
    if args.test_module:
        passed, failed, listed = run_cocotb(args, directory, build_dir, plusargs)
    else:
        passed, failed, listed = run_plain(args, directory, build_dir, plusargs)

    # Require the coverage data of this run
    if not coverage_file.exists() or coverage_file.stat().st_size == 0:
        print(f"coverage-sim: {args.name}: no coverage data in {coverage_file}")
        failed = max(failed, 1)

    print(f"coverage-sim: {args.name}: {passed} passed, {failed} failed, {listed} known", flush=True)
    return failed == 0


def model_lock(args, mode):
    # Hold the model while building or running it
    # Runs started side by side rebuild the same model, and a relink under a running test fails its start.
    directory = model_dir(args)
    directory.mkdir(parents=True, exist_ok=True)
    handle = open(directory.parent / f"{directory.name}.lock", "w")
    fcntl.flock(handle, mode)
    return handle


def main():
    args = parse_args()
    os.chdir(ROOT)
    ok = True
    if args.stage in ("all", "build"):
        with model_lock(args, fcntl.LOCK_EX):
            ok = build(args)
    if ok and args.stage in ("all", "run"):
        with model_lock(args, fcntl.LOCK_SH):
            ok = run(args)
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
