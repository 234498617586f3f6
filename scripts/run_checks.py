#!/usr/bin/env python3
"""Run the CI make targets and print one closing count."""

import os
import re
import resource
import subprocess
import sys
import time

from known_failures import read_known_failures

SIM_LINE = re.compile(r"^(?:sim: |verilator: )?([\w.-]+): (\d+) passed, (\d+) failed(?:, (\d+) known)?\b")
PYTEST_LINE = re.compile(r"^=+ (.*) in [0-9.]+s.*=+$")
MUTANT_LINE = re.compile(r"^mutants: (\d+) killed, (\d+) survived, (\d+) not run$")
COVERAGE_LINE = re.compile(
    r"^coverage target (met|MISSED): lines ([0-9.]+)%, branches ([0-9.]+)%, cover points (\d+) of (\d+) hit, (\d+) waived"
)


def start(target, jobs, folder):
    command = ["make", f"-j{jobs}", "-k", "--output-sync=target", target]
    print(f"checks: make {target} started", flush=True)
    log_path = os.path.join(folder, f"{target}.log")
    handle = open(log_path, "w")
    proc = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT, text=True)
    return {"target": target, "proc": proc, "log": log_path, "handle": handle, "start": time.time()}


def finish(step):
    status = step["proc"].returncode
    step["handle"].close()
    with open(step["log"]) as handle:
        lines = [line.rstrip("\n") for line in handle]
    print(f"checks: output of make {step['target']}", flush=True)
    for line in lines:
        print(line)
    print(f"checks: make {step['target']} ended with {status} after {step['seconds']:.0f} s, "
          f"CPU {step['cpu'] / 60:.1f} min", flush=True)
    return status, lines


def run_together(targets, jobs, folder):
    # Start every step at once so that no core idles while one step runs its longest job
    steps = [start(target, jobs, folder) for target in targets]
    pending = list(steps)
    while pending:
        time.sleep(5)
        for step in list(pending):
            # Reap the step here to read the CPU time of its whole process tree
            pid, status, usage = os.wait4(step["proc"].pid, os.WNOHANG)
            if pid == 0:
                continue
            step["proc"].returncode = os.waitstatus_to_exitcode(status)
            step["seconds"] = time.time() - step["start"]
            step["cpu"] = usage.ru_utime + usage.ru_stime
            print(f"checks: make {step['target']} done after {step['seconds']:.0f} s", flush=True)
            pending.remove(step)
    return {step["target"]: finish(step) for step in steps}


def count_tests(lines):
    passed = failed = known = 0
    for line in lines:
        match = SIM_LINE.match(line)
        if match:
            passed += int(match.group(2))
            failed += int(match.group(3))
            known += int(match.group(4) or 0)
            continue
        match = PYTEST_LINE.match(line)
        if match:
            for amount, word in re.findall(r"(\d+) (\w+)", match.group(1)):
                if word == "passed":
                    passed += int(amount)
                elif word in ("failed", "error", "errors"):
                    failed += int(amount)
                elif word in ("xfailed",):
                    known += int(amount)
                elif word in ("skipped",):
                    failed += int(amount)
    return passed, failed, known


def main():
    jobs = os.cpu_count() or 2
    folder = os.path.join("build", "checks")
    os.makedirs(folder, exist_ok=True)
    passed = failed = known = 0
    begin = time.time()

    # Run every step side by side
    results = run_together(["lint", "elab", "test-ci", "formal", "mutants", "coverage-rtl"], jobs, folder)

    # Merge the cover points once both simulators' runs are done
    results.update(run_together(["coverage-points"], jobs, folder))

    # Lint and elaboration count one check per target
    for target in ("lint", "elab"):
        status, _ = results[target]
        if status == 0:
            passed += 1
        else:
            failed += 1

    # Tests count their own cases, those of make coverage-rtl from their Verilator runs
    status, lines = results["test-ci"]
    rtl_lines = [line for line in results["coverage-rtl"][1] if line.startswith("verilator: ")]
    test_passed, test_failed, test_known = count_tests(lines + rtl_lines)
    if not rtl_lines:
        print("checks: the coverage run reported no test result", flush=True)
        test_failed += 1
    if status != 0 and test_failed == 0:
        test_failed = 1
    if test_passed + test_failed + test_known == 0:
        print("checks: no test ran", flush=True)
        test_failed = 1
    passed += test_passed
    failed += test_failed
    known += test_known

    # Formal proofs count their own properties
    status, lines = results["formal"]
    formal_passed, formal_failed, _ = count_tests(lines)
    if status != 0 and formal_failed == 0:
        formal_failed = 1
    if formal_passed + formal_failed == 0:
        print("checks: no proof ran", flush=True)
        formal_failed = 1
    passed += formal_passed
    failed += formal_failed

    # Mutants of the units whose tests pass
    status, lines = results["mutants"]
    summary = [MUTANT_LINE.match(line) for line in lines]
    summary = [match for match in summary if match]
    if status == 0 and summary:
        passed += 1
    else:
        print("checks: mutant run failed or printed no summary", flush=True)
        failed += 1

    # Line and branch coverage and the cover points against the target
    rtl_status, _ = results["coverage-rtl"]
    status, lines = results["coverage-points"]
    status = status or rtl_status
    summary = [COVERAGE_LINE.match(line) for line in lines]
    summary = [match for match in summary if match]
    if status == 0 and summary and summary[-1].group(1) == "met":
        passed += 1
    elif summary and "coverage" in read_known_failures():
        print(f"checks: coverage {summary[-1].group(1)} its target but the run had failures, "
              "listed in the known issues", flush=True)
        known += 1
    else:
        print("checks: coverage failed or printed no summary", flush=True)
        failed += 1

    print(f"checks: {known} known failures listed in the README")
    cpu = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"checks: all steps took {(time.time() - begin) / 60:.1f} min on {jobs} cores, "
          f"CPU {(cpu.ru_utime + cpu.ru_stime) / 60:.1f} min")
    print(f"{passed} passed, {failed} failed")
    sys.exit(0 if failed == 0 else 1)


if __name__ == "__main__":
    main()
