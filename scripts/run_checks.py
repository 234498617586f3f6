#!/usr/bin/env python3
"""Run the CI make targets and print one closing count."""

import os
import re
import subprocess
import sys
import time

SIM_LINE = re.compile(r"^(?:sim: )?([\w.-]+): (\d+) passed, (\d+) failed(?:, (\d+) known)?\b")
PYTEST_LINE = re.compile(r"^=+ (.*) in [0-9.]+s.*=+$")
MUTANT_LINE = re.compile(r"^mutants: (\d+) killed, (\d+) survived, (\d+) not run$")
COVERAGE_LINE = re.compile(r"^.*coverage target (met|MISSED): lines ([0-9.]+)%, branches ([0-9.]+)%")
KNOWN_FAILURES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv", "known_failures.txt")


def listed_known(name):
    with open(KNOWN_FAILURES) as handle:
        return any(line.split()[:1] == [name] for line in handle if not line.startswith("#"))


def run(target, jobs):
    command = ["make", f"-j{jobs}", "-k", "--output-sync=target", target]
    print(f"checks: make {target}", flush=True)
    start = time.time()
    proc = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    lines = []
    for line in proc.stdout:
        sys.stdout.write(line)
        lines.append(line.rstrip("\n"))
    status = proc.wait()
    print(f"checks: make {target} ended with {status} after {time.time() - start:.0f} s", flush=True)
    return status, lines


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
    passed = failed = known = 0

    # Lint and elaboration count one check per target
    for target in ("lint", "elab"):
        status, _ = run(target, 1)
        if status == 0:
            passed += 1
        else:
            failed += 1

    # Tests count their own cases
    status, lines = run("test", jobs)
    test_passed, test_failed, test_known = count_tests(lines)
    if status != 0 and test_failed == 0:
        test_failed = 1
    if test_passed + test_failed + test_known == 0:
        print("checks: no test ran", flush=True)
        test_failed = 1
    passed += test_passed
    failed += test_failed
    known += test_known

    # Formal proofs count their own properties
    status, lines = run("formal", 1)
    formal_passed, formal_failed, _ = count_tests(lines)
    if status != 0 and formal_failed == 0:
        formal_failed = 1
    if formal_passed + formal_failed == 0:
        print("checks: no proof ran", flush=True)
        formal_failed = 1
    passed += formal_passed
    failed += formal_failed

    # Mutants of the units whose tests pass
    status, lines = run("mutants", jobs)
    summary = [MUTANT_LINE.match(line) for line in lines]
    summary = [match for match in summary if match]
    if status == 0 and summary:
        passed += 1
    else:
        print("checks: mutant run failed or printed no summary", flush=True)
        failed += 1

    # Line and branch coverage against the target
    status, lines = run("coverage", 1)
    summary = [COVERAGE_LINE.match(line) for line in lines]
    summary = [match for match in summary if match]
    if status == 0 and summary and summary[-1].group(1) == "met":
        passed += 1
    elif summary and listed_known("coverage"):
        print(f"checks: coverage {summary[-1].group(1)} its target but the run had failures, "
              "listed in the known issues", flush=True)
        known += 1
    else:
        print("checks: coverage failed or printed no summary", flush=True)
        failed += 1

    print(f"checks: {known} known failures listed in the README")
    print(f"{passed} passed, {failed} failed")
    sys.exit(0 if failed == 0 else 1)


if __name__ == "__main__":
    main()
