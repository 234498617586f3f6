#!/usr/bin/env python3
"""Line and branch coverage of the RTL"""

import argparse
import contextlib
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import coverage_report  # noqa: E402
import coverage_sim  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
SIM_SCRIPT = "scripts/coverage_sim.py"
RESULT_LINE = re.compile(r"^coverage-sim: [\w.-]+: (\d+) passed, (\d+) failed, (\d+) known$")

# Open the whole design to cocotb only where a test walks the hierarchy below its testbench.
# Full VPI access triples the generated C++ and its compile time.
FULL_PUBLIC_TOPS = {"ck_common_tb"}


class Job:
    def __init__(self, kind, name, target, command, log, depends=(), shell=False):
        self.kind = kind
        self.name = name
        self.target = target
        self.command = command
        self.log = log
        self.depends = set(depends)
        self.shell = shell
        self.state = "waiting"
        self.process = None
        self.log_file = None
        self.start = None
        self.seconds = 0.0
        self.cpu = 0.0
        self.key = f"{kind}:{name}"
        self.estimate = 5.0
        self.priority = 0.0


def parse_args():
    parser = argparse.ArgumentParser(description="Run every simulation test under Verilator and report coverage")
    parser.add_argument("--build", default="build/coverage", help="coverage build folder")
    parser.add_argument("--jobs", type=int, default=os.cpu_count(), help="jobs at once, and C++ compile slots")
    parser.add_argument("--timeout", type=int, default=300, help="seconds allowed to one test or step")
    parser.add_argument("--build-timeout", type=int, default=1200, help="seconds allowed to one model build")
    parser.add_argument("--only", action="append", default=[], help="run only these make targets")
    parser.add_argument("--exclude", action="append", default=[], help="leave out make targets matching this pattern")
    parser.add_argument("--report-results", action="append", default=[],
                        help="print the test counts of the runs of make targets matching this pattern")
    parser.add_argument("--report-only", action="store_true", help="merge and report the data already in --build")
    return parser.parse_args()


def log(message):
    print(f"coverage: {message}", flush=True)


def require_tools():
    missing = [tool for tool in ("verilator", "verilator_coverage", "make") if shutil.which(tool) is None]
    try:
        import cocotb_tools.runner  # noqa: F401
    except ImportError:
        missing.append("cocotb (python package cocotb_tools)")
    if missing:
        log(f"missing tools: {', '.join(missing)}")
        sys.exit(2)


def make_command(build):
    return ["make", "--no-print-directory", "-C", str(ROOT), f"BUILD={build}", f"PYTHON={sys.executable}"]


def clean_environment():
    # Read recipes without the flags of a make that started this script
    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEFILES"):
        env.pop(name, None)
    return env


def list_targets(build):
    command = make_command(build) + ["--eval", "coverage-list-tests: ; @echo $(TESTS)", "coverage-list-tests"]
    output = subprocess.run(command, capture_output=True, text=True, env=clean_environment())
    if output.returncode != 0:
        log("cannot list the test targets")
        print(output.stderr)
        sys.exit(2)
    return output.stdout.split()


def recipe(target, build, sim_run):
    command = make_command(build) + ["-n", target, f"SIM_RUN={sim_run}"]
    output = subprocess.run(command, capture_output=True, text=True, env=clean_environment())
    if output.returncode != 0:
        log(f"cannot expand the recipe of {target}")
        print(output.stderr)
        sys.exit(2)

    # Join continued lines the way the shell would see them
    lines = []
    pending = ""
    for line in output.stdout.splitlines():
        if line.endswith("\\"):
            pending += line[:-1] + " "
            continue
        lines.append(pending + line)
        pending = ""
    return [line for line in lines if line.strip()]


def plan(targets, build, sim_run, history):
    jobs = {}
    tests = []
    skipped = []
    for target in targets:
        lines = recipe(target, build, sim_run)
        if not any(SIM_SCRIPT in line for line in lines):
            skipped.append(target)
            continue

        # Order each target's steps: simulations wait for the steps before them
        barrier = set()
        since_barrier = set()
        for index, line in enumerate(lines):
            if SIM_SCRIPT in line:
                words = shlex.split(line)
                position = next(i for i, word in enumerate(words) if word.endswith(SIM_SCRIPT))
                args = coverage_sim.parse_args(words[position + 1 :])
                if args.test_module and args.top in FULL_PUBLIC_TOPS:
                    words.append("--public=all")
                    args.public = "all"
                key = coverage_sim.model_key(args)
                build_key = f"build:{key}"
                if build_key not in jobs:
                    jobs[build_key] = Job(
                        "build", key, target, words + ["--stage", "build"], Path(build) / "logs" / f"build_{key}.log"
                    )
                    size = sum(path.stat().st_size for path in coverage_sim.source_files(args) if path.exists())
                    jobs[build_key].estimate = history.get(build_key, size / 2000)
                run = Job(
                    "run",
                    args.name,
                    target,
                    words + ["--stage", "run"],
                    Path(build) / "logs" / f"run_{args.name}.log",
                    depends=barrier | {build_key},
                )
                if run.key in jobs:
                    log(f"test name {args.name} appears twice")
                    sys.exit(2)
                run.sim_dir = Path(args.build) / args.name
                run.estimate = history.get(run.key, 60.0)
                jobs[run.key] = run
                since_barrier.add(run.key)
                tests.append(run)
            else:
                step = Job(
                    "step",
                    f"{target}.{index}",
                    target,
                    line,
                    Path(build) / "logs" / f"step_{target}_{index}.log",
                    depends=barrier | since_barrier,
                    shell=True,
                )
                jobs[step.key] = step
                barrier = barrier | since_barrier | {step.key}
                since_barrier = set()

    # Rank each job by the longest chain of estimated work it starts
    followers = {key: [job for job in jobs.values() if key in job.depends] for key in jobs}

    def rank(job):
        if not job.priority:
            job.priority = job.estimate + max((rank(other) for other in followers[job.key]), default=0.0)
        return job.priority

    for job in jobs.values():
        rank(job)
    return jobs, tests, skipped


def create_jobserver(build, slots):
    path = Path(build) / "jobserver.fifo"
    if path.exists():
        path.unlink()
    os.mkfifo(path)
    handle = os.open(path, os.O_RDWR)
    os.write(handle, b"+" * max(slots - 1, 0))
    return path, handle


def start(job, env, elapsed):
    job.log.parent.mkdir(parents=True, exist_ok=True)
    job.log_file = open(job.log, "w")
    job.process = subprocess.Popen(
        job.command,
        shell=job.shell,
        cwd=ROOT,
        env=env,
        stdout=job.log_file,
        stderr=subprocess.STDOUT,
        start_new_session=True,
    )
    job.start = time.monotonic()
    job.state = "running"
    log(f"[{elapsed():5.0f} s] start {job.kind} {job.name}")


def tail(path, count=15):
    lines = Path(path).read_text(errors="replace").splitlines()
    return lines[-count:]


def poll(job):
    # Reap the job with its resource use, which counts every compiler and simulator below it
    pid, status, usage = os.wait4(job.process.pid, os.WNOHANG)
    if pid == 0:
        return None
    job.process.returncode = os.waitstatus_to_exitcode(status)
    job.cpu = usage.ru_utime + usage.ru_stime
    return job.process.returncode


def finish(job, status, elapsed, reason=""):
    job.seconds = time.monotonic() - job.start
    job.log_file.close()
    job.state = "passed" if status == 0 else "failed"
    word = "done" if status == 0 else "FAILED"
    log(f"[{elapsed():5.0f} s] {word} {job.kind} {job.name} in {job.seconds:.0f} s, {job.cpu:.0f} s of CPU{reason}")
    if status != 0:
        for line in tail(job.log):
            print(f"    {line}")


def schedule(jobs, slots, timeouts, jobserver):
    begin = time.monotonic()

    def elapsed():
        return time.monotonic() - begin

    env = clean_environment()
    env["MAKEFLAGS"] = f"-j{slots} --jobserver-auth=fifo:{jobserver}"
    running = []
    try:
        while True:
            # Drop jobs whose inputs failed
            for job in jobs.values():
                if job.state == "waiting" and any(jobs[name].state in ("failed", "skipped") for name in job.depends):
                    job.state = "skipped"
                    log(f"[{elapsed():5.0f} s] skip {job.kind} {job.name}: an earlier step failed")

            # Start ready jobs, longest chain of work first
            ready = [
                job
                for job in jobs.values()
                if job.state == "waiting" and all(jobs[name].state == "passed" for name in job.depends)
            ]
            ready.sort(key=lambda job: -job.priority)
            while ready and len(running) < slots:
                job = ready.pop(0)
                start(job, env, elapsed)
                running.append(job)

            if not running:
                break

            time.sleep(0.5)
            for job in list(running):
                status = poll(job)
                limit = timeouts[job.kind == "build"]
                if status is None and time.monotonic() - job.start > limit:
                    os.killpg(job.process.pid, signal.SIGKILL)
                    while poll(job) is None:
                        time.sleep(0.1)
                    finish(job, 1, elapsed, f": timed out after {limit} s")
                    running.remove(job)
                elif status is not None:
                    finish(job, status, elapsed)
                    running.remove(job)
    finally:
        # Stop every job still running when the scheduler itself is stopped
        for job in running:
            with contextlib.suppress(ProcessLookupError):
                os.killpg(job.process.pid, signal.SIGKILL)
            with contextlib.suppress(ChildProcessError):
                job.process.wait()
            job.log_file.close()
    return elapsed()


def summarize_tests(tests, skipped_targets):
    log("tests under Verilator:")
    for job in tests:
        print(f"    {job.name:28s} {job.state:8s} {job.seconds:6.0f} s   {job.target}")
    for target in skipped_targets:
        print(f"    {target:28s} not run: its recipe holds no simulation")
    passed = sum(job.state == "passed" for job in tests)
    failed = len(tests) - passed
    return passed, failed


def report_results(tests, patterns):
    # Print each run's counts in the simulator runner's form, so a closing count can take them
    for job in tests:
        if not any(re.fullmatch(pattern, job.target) for pattern in patterns):
            continue
        counts = None
        if job.log.exists():
            for line in job.log.read_text(errors="replace").splitlines():
                match = RESULT_LINE.match(line)
                if match:
                    counts = match.groups()
        if job.state != "passed" and (counts is None or counts[1] == "0"):
            counts = (counts or ("0", "0", "0"))[0], "1", (counts or ("0", "0", "0"))[2]
        passed, failed, known = counts or ("0", "1", "0")
        print(f"verilator: {job.name}: {passed} passed, {failed} failed, {known} known", flush=True)


def stop(signum, frame):
    raise KeyboardInterrupt


def main():
    signal.signal(signal.SIGTERM, stop)
    args = parse_args()
    os.chdir(ROOT)
    require_tools()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    sim_dir = build / "sim"
    sim_run = shlex.join(
        [
            sys.executable,
            SIM_SCRIPT,
            "--build",
            str(sim_dir),
            "--models",
            str(build / "models"),
            "--runtime",
            str(build / "runtime"),
        ]
    )

    targets = list_targets(build)
    if args.only:
        targets = [target for target in targets if target in args.only]
    excluded = [target for target in targets if any(re.fullmatch(pattern, target) for pattern in args.exclude)]
    if excluded:
        log(f"{len(excluded)} targets left out by --exclude: {' '.join(excluded)}")
        targets = [target for target in targets if target not in excluded]
    history_path = build / "durations.json"
    history = json.loads(history_path.read_text()) if history_path.exists() else {}
    jobs, tests, skipped_targets = plan(targets, build, sim_run, history)
    builds = [job for job in jobs.values() if job.kind == "build"]
    log(f"{len(tests)} tests in {len(targets) - len(skipped_targets)} targets, {len(builds)} models, {args.jobs} slots")

    wall = 0.0
    if not args.report_only:
        jobserver, handle = create_jobserver(build, args.jobs)
        try:
            wall = schedule(jobs, args.jobs, (args.timeout, args.build_timeout), jobserver)
        finally:
            os.close(handle)
            jobserver.unlink()
        passed, failed = summarize_tests(tests, skipped_targets)
        report_results(tests, args.report_results)
        history.update({job.key: round(job.seconds, 1) for job in jobs.values() if job.state == "passed"})
        history_path.write_text(json.dumps(history, indent=1, sort_keys=True) + "\n")
    else:
        passed, failed = len(tests), 0

    # Merge the data of the passing tests only
    record = build / "passed.json"
    if args.report_only:
        names = set(json.loads(record.read_text())) if record.exists() else set()
        counted = [job for job in tests if job.name in names]
    else:
        counted = [job for job in tests if job.state == "passed"]
        record.write_text(json.dumps([job.name for job in counted], indent=1) + "\n")
    data = [job.sim_dir / "coverage.dat" for job in counted]
    present = [path for path in data if path.exists()]
    missing = [job.name for job, path in zip(counted, data) if not path.exists()]
    if missing:
        failed = max(failed, len(missing))
        log(f"no coverage data from: {', '.join(missing)}")
    left_out = [job.name for job in tests if job not in counted]
    if left_out:
        log(f"data of failed, skipped or unrecorded tests left out: {', '.join(left_out)}")
    others = [job.sim_dir / "coverage.dat" for job in tests if job not in counted]
    others = [path for path in others if path.exists()]
    models = [build / "models" / job.name for job in builds]
    result = coverage_report.report(present, others, models, build, ROOT)

    if args.report_only:
        log("report only, no test was run")
    else:
        cpu = sum(job.cpu for job in jobs.values())
        log(f"{passed} tests passed, {failed} failed, run time {wall / 60:.1f} min, "
            f"CPU time {cpu / 60:.1f} min")
    if failed or not result:
        sys.exit(1)


if __name__ == "__main__":
    main()
