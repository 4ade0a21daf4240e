#!/usr/bin/env python3
# =============================================================================
# run_tests.py : parallel runner for the test lists
# =============================================================================

import argparse
import fnmatch
import os
import re
import signal
import statistics
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
LISTS = ROOT / "dv" / "tests" / "lists"
KNOWN = ROOT / "dv" / "tests" / "known_issues.txt"
TIMES = ROOT / "dv" / "tests" / "run_times.txt"
LOGS = ROOT / "build" / "tests"
TIMEOUT_S = 180
BUILD_TIMEOUT_S = 1800
DEFAULT_CPU_S = {"sim": 30.0, "coverage": 90.0, "build": 120.0}
LINE_RE = re.compile(r"^([A-Za-z0-9][A-Za-z0-9_.+-]*)\s*:\s*(\S.*)$")


# -----------------------------------------------------------------------------
# Parsing
# -----------------------------------------------------------------------------

def read_lists(only=None):
    """Return (tests, errors), tests as (name, command, origin)."""
    tests, errors, seen = [], [], {}
    for path in sorted(LISTS.glob("*.list")):
        if only and path.stem not in only:
            continue
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            origin = f"{path.relative_to(ROOT)}:{number}"
            match = LINE_RE.match(line)
            if not match:
                errors.append((origin, f"line does not parse: {raw!r}"))
                continue
            name, command = match.groups()
            if name in seen:
                errors.append((origin, f"test {name} also at {seen[name]}"))
                continue
            seen[name] = origin
            tests.append((name, command, origin))
    return tests, errors


def read_known():
    known, errors = {}, []
    if not KNOWN.exists():
        return known, errors
    for number, raw in enumerate(KNOWN.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = LINE_RE.match(line)
        if not match:
            errors.append((f"{KNOWN.relative_to(ROOT)}:{number}",
                           f"line does not parse: {raw!r}"))
            continue
        known[match.group(1)] = match.group(2)
    return known, errors


def read_times(path=TIMES):
    """CPU seconds by (engine, test) from the recorded run times."""
    times = {}
    if not Path(path).exists():
        return times
    for raw in Path(path).read_text().splitlines():
        words = raw.split("#")[0].split()
        if len(words) < 3:
            continue
        try:
            times[(words[1], words[0])] = float(words[2])
        except ValueError:
            continue
    return times


def list_of(test):
    return Path(test[2].split(":")[0]).stem


# -----------------------------------------------------------------------------
# Running
# -----------------------------------------------------------------------------

def run_one(name, command, timeout, logs, env=None):
    """Run one command. Returns (name, verdict, detail, wall s, CPU s).

    The CPU time is that of the shell and every descendant it waited for, as
    wait4 reports it, so it holds for the whole test however loaded the
    machine is.
    """
    log = logs / f"{name}.log"
    start = time.monotonic()
    with open(log, "w") as out:
        out.write(f"# {command}\n")
        out.flush()
        proc = subprocess.Popen(["bash", "-c", command], cwd=ROOT, env=env,
                                stdin=subprocess.DEVNULL, stdout=out,
                                stderr=subprocess.STDOUT,
                                start_new_session=True)
        timed_out = False
        pause = 0.02
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() - start > timeout:
                os.killpg(proc.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(proc.pid, 0)
                timed_out = True
                break
            time.sleep(pause)
            pause = min(2 * pause, 0.5)
        proc.returncode = os.waitstatus_to_exitcode(status)
        cpu = usage.ru_utime + usage.ru_stime
        if timed_out:
            verdict, detail = "FAIL", f"timed out after {timeout} s"
            out.write(f"\n# timed out after {timeout} s\n")
        elif proc.returncode == 0:
            verdict, detail = "PASS", ""
        else:
            verdict, detail = "FAIL", f"exit {proc.returncode}"
        out.write(f"\n# wall {time.monotonic() - start:.1f} s, CPU {cpu:.1f} s\n")
    return name, verdict, detail, time.monotonic() - start, cpu


class Job:
    """One run of the pool: a test on one engine, or a build ahead of tests."""

    def __init__(self, name, command, engine, timeout, logs, estimate, env=None, gate=None):
        self.name = name
        self.command = command
        self.engine = engine
        self.timeout = timeout
        self.logs = logs
        self.estimate = estimate
        self.env = env
        self.gate = gate
        self.opener = False
        self.after = set()


class Pool:
    """Longest run first, over a fixed number of workers.

    A job waits for the builds named in its after set. Jobs that share a gate
    (the coverage runs of one list) wait for the gate's opener, its shortest
    run, which makes the list's testbench build. Two runs of one test never
    overlap, because they write the same output folders.
    """

    def __init__(self, jobs, report):
        self.workers = max(1, jobs)
        self.report = report
        self.pending = []
        self.busy = set()
        self.done = set()
        self.gates = {}
        self.ready = threading.Condition()

    def add(self, jobs):
        by_gate = {}
        for job in jobs:
            if job.gate:
                by_gate.setdefault(job.gate, []).append(job)
        for gate, members in by_gate.items():
            min(members, key=lambda job: job.estimate).opener = True
            self.gates.setdefault(gate, "closed")
        total = {gate: sum(job.estimate for job in members) for gate, members in by_gate.items()}

        def rank(job):
            if job.engine == "build":
                return (0, -job.estimate)
            if job.opener:
                return (1, -total[job.gate])
            return (2, -job.estimate)

        self.pending = sorted(self.pending + list(jobs), key=rank)

    def eligible(self, job):
        if job.name in self.busy or not job.after <= self.done:
            return False
        if job.gate is None or self.gates[job.gate] == "open":
            return True
        return job.opener and self.gates[job.gate] == "closed"

    def take(self):
        with self.ready:
            while self.pending:
                for index, job in enumerate(self.pending):
                    if self.eligible(job):
                        self.busy.add(job.name)
                        if job.opener:
                            self.gates[job.gate] = "opening"
                        return self.pending.pop(index)
                self.ready.wait()
            return None

    def work(self):
        while (job := self.take()) is not None:
            try:
                result = run_one(job.name, job.command, job.timeout, job.logs, job.env)
            except OSError as error:
                result = (job.name, "FAIL", f"runner error: {error}", 0.0, 0.0)
            self.report(job, result)
            with self.ready:
                self.busy.discard(job.name)
                self.done.add(job.name)
                if job.opener:
                    self.gates[job.gate] = "open"
                self.ready.notify_all()

    def run(self):
        threads = [threading.Thread(target=self.work) for _ in range(self.workers)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()


def estimate(times, engine, name, group_of):
    """Recorded CPU seconds, or the median of the test's list."""
    if (engine, name) in times:
        return times[(engine, name)]
    group = group_of.get(name)
    peers = [seconds for (kind, other), seconds in times.items()
             if kind == engine and group_of.get(other) == group]
    return statistics.median(peers) if peers else DEFAULT_CPU_S[engine]


class Tally:
    """Counts and printed lines of one set of runs."""

    def __init__(self, known, stream=None):
        self.known = known
        self.stream = stream
        self.passed = self.failed = self.known_failed = 0
        self.records = []
        self.lock = threading.Lock()

    def add(self, job, result, label=""):
        name, verdict, detail, seconds, cpu = result
        timing = f"{seconds:7.1f} s {cpu:7.1f} s CPU"
        with self.lock:
            self.records.append((name, job.engine, seconds, cpu, verdict))
            if verdict == "PASS":
                self.passed += 1
                note = "  (listed as known issue, now passes)" if name in self.known else ""
                line = f"PASS {name:40s} {timing}{note}"
            elif name in self.known:
                self.known_failed += 1
                line = f"KNOWN {name:39s} {timing}  {detail}: {self.known[name]}"
            else:
                self.failed += 1
                line = f"FAIL {name:40s} {timing}  {detail}, log {job.logs / name}.log"
            print(line + label)
            sys.stdout.flush()
            if self.stream:
                self.stream.write(line + "\n")
                self.stream.flush()

    def write_times(self, path):
        with open(path, "w") as out:
            for name, engine, seconds, cpu, verdict in sorted(self.records):
                out.write(f"{name} {engine} {cpu:.1f} {seconds:.1f} {verdict}\n")


def merge_times(sources):
    """Fold measured CPU seconds into dv/tests/run_times.txt."""
    times = read_times()
    for source in sources:
        for raw in Path(source).read_text().splitlines():
            words = raw.split()
            if len(words) >= 3:
                times[(words[1], words[0])] = float(words[2])
    names = {name for _, name in times}
    width = max(map(len, names), default=10)
    header = [
        "# " + "=" * 77,
        "# run_times.txt : CPU seconds of each run, for the runner's order",
        "# " + "=" * 77,
        "# Generated by dv/run_tests.py --merge-times from the times.txt files that",
        "# make test and the coverage runs leave in their log folders. The runner",
        "# starts the longest runs first. A test missing here takes the median of",
        "# its list.",
    ]
    rows = [f"{name:{width}s} {engine:8s} {seconds:8.1f}"
            for (engine, name), seconds in sorted(times.items(), key=lambda item: item[0][::-1])]
    TIMES.write_text("\n".join(header + rows) + "\n")
    print(f"{len(rows)} run times in {TIMES.relative_to(ROOT)}")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(allow_abbrev=False)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--filter", default=None,
                        help="glob on test names")
    parser.add_argument("--timeout", type=int, default=TIMEOUT_S)
    parser.add_argument("--lists", default=None,
                        help="comma-separated list names, all lists if absent")
    parser.add_argument("--logs", default=str(LOGS), help="folder of the run logs")
    parser.add_argument("--prebuild", action="append", nargs=3, default=[],
                        metavar=("NAME", "GLOB", "COMMAND"),
                        help="build run ahead of the selected tests that GLOB matches")
    parser.add_argument("--coverage", action="store_true",
                        help="also run the coverage-ci set in the same pool")
    parser.add_argument("--merge-times", nargs="+", metavar="TIMES",
                        help="fold these times.txt files into run_times.txt and stop")
    args, rest = parser.parse_known_args()
    if args.merge_times:
        merge_times(args.merge_times)
        return 0
    logs = Path(args.logs)
    if rest and not args.coverage:
        parser.error(f"arguments not understood: {' '.join(rest)}")

    only = set(args.lists.split(",")) if args.lists else None
    tests, errors = read_lists(only)
    known, known_errors = read_known()
    errors += known_errors
    if args.filter:
        tests = [t for t in tests if fnmatch.fnmatch(t[0], args.filter)]

    logs.mkdir(parents=True, exist_ok=True)
    times = read_times()
    group_of = {test[0]: list_of(test) for test in read_lists()[0]}
    tally = Tally(known)
    start = time.monotonic()

    # Parse errors
    for origin, message in errors:
        print(f"FAIL {origin}: {message}")
        tally.failed += 1

    if not tests:
        print("FAIL no test found in dv/tests/lists")
        tally.failed += 1

    jobs = [Job(name, command, "sim", args.timeout, logs,
                estimate(times, "sim", name, group_of))
            for name, command, _ in tests]

    # Builds ahead of the tests that need them. A failed build is reported
    # here but not counted, because its tests retry it and fail on their own.
    builds = []
    for name, pattern, command in args.prebuild:
        needing = [job for job in jobs if fnmatch.fnmatch(job.name, pattern)]
        if not needing:
            continue
        build = Job(name, command, "build", BUILD_TIMEOUT_S, logs,
                    estimate(times, "build", name, {}))
        for job in needing:
            job.after.add(build.name)
        builds.append(build)

    coverage = None
    if args.coverage:
        sys.path.insert(0, str(ROOT / "dv" / "scripts"))
        import coverage_runs
        coverage_args = coverage_runs.options().parse_args(rest)
        coverage = coverage_runs.Set(coverage_args, read_lists()[0], known, times, group_of)
        for message in coverage.errors:
            print(f"FAIL coverage: {message}")
            tally.failed += 1

    def report(job, result):
        if job.engine == "build":
            name, verdict, detail, seconds, cpu = result
            tail = "" if verdict == "PASS" else f"  {detail}, log {job.logs / name}.log"
            with tally.lock:
                tally.records.append((name, "build", seconds, cpu, verdict))
                print(f"BUILD {verdict.lower():4s} {name:34s} {seconds:7.1f} s {cpu:7.1f} s CPU{tail}")
                sys.stdout.flush()
        elif job.engine == "coverage":
            coverage.tally.add(job, result, "  [coverage]")
        else:
            tally.add(job, result)

    pool = Pool(args.jobs, report)
    pool.add(builds + jobs + (coverage.jobs if coverage else []))
    pool.run()
    wall = time.monotonic() - start

    # Known issues that name no test
    names = {t[0] for t in tests}
    if not args.filter and not only:
        for name in sorted(set(known) - names):
            print(f"NOTE known issue {name} names no test in the lists")

    tally.write_times(logs / "times.txt")
    cpu = sum(record[3] for record in tally.records)
    if tally.known_failed:
        print(f"{tally.known_failed} known issues failed as listed")
    print(f"{tally.passed} passed, {tally.failed} failed, {wall:.0f} s, {cpu:.0f} s CPU")
    status = 1 if tally.failed else 0
    if coverage:
        status |= coverage.finish()
    return status


if __name__ == "__main__":
    sys.exit(main())
