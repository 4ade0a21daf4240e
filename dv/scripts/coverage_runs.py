#!/usr/bin/env python3
# =============================================================================
# coverage_runs.py : test selection and runs for the coverage build
# =============================================================================

import argparse
import fnmatch
import os
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402


def cover_patterns(path):
    """Test name patterns named as pass evidence by the cover point table."""
    patterns = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        name, colon, rest = line.partition(":")
        if not colon or not rest.split():
            sys.exit(f"coverage_runs: {path}:{number}: line does not parse")
        for item in rest.split():
            kind, _, argument = item.partition(":")
            if kind == "pass" and argument not in patterns:
                patterns.append(argument)
    return patterns


def options():
    parser = argparse.ArgumentParser(allow_abbrev=False)
    parser.add_argument("--coverage-lists", default="", help="comma-separated lists run whole")
    parser.add_argument("--tests", help="file naming the tests to run, one a line")
    parser.add_argument("--cover-points", help="also run the tests this table names")
    parser.add_argument("--first", action="store_true",
                        help="of the tests a cover point pattern names, run only the first")
    parser.add_argument("--coverage-timeout", type=int, default=1200)
    parser.add_argument("--coverage-dir", default=os.environ.get("AK_COVERAGE_DIR"),
                        help="folder of the builds and counts")
    parser.add_argument("--coverage-logs", required=True, help="folder of the run logs")
    parser.add_argument("--runs", help="write the run summary here as well")
    return parser


def select(tests, lists, tests_file, cover_points, first):
    """Chosen tests as (name, command, origin), and the selection errors."""
    errors = []
    wanted = set(filter(None, lists.split(",")))
    chosen = [test for test in tests if run_tests.list_of(test) in wanted]
    names = {test[0] for test in chosen}

    # Tests named one a line
    if tests_file:
        by_name = {test[0]: test for test in tests}
        for number, raw in enumerate(Path(tests_file).read_text().splitlines(), 1):
            name = raw.split("#")[0].strip()
            if not name or name in names:
                continue
            if name not in by_name:
                errors.append(f"{tests_file}:{number}: test {name} not in the lists")
                continue
            chosen.append(by_name[name])
            names.add(name)

    # Tests of the cover points outside those lists
    if cover_points:
        for pattern in cover_patterns(cover_points):
            matches = [test for test in tests if fnmatch.fnmatch(test[0], pattern)]
            if not matches:
                errors.append(f"cover point pattern {pattern} names no test")
                continue
            if first and any(test[0] in names for test in matches):
                continue
            for test in matches[:1] if first else matches:
                if test[0] not in names:
                    chosen.append(test)
                    names.add(test[0])
    return chosen, errors


class Set:
    """Coverage runs as jobs of the test runner's pool."""

    def __init__(self, args, tests, known, times, group_of):
        if not args.coverage_dir:
            sys.exit("coverage_runs: no --coverage-dir and AK_COVERAGE_DIR not set")
        chosen, self.errors = select(tests, args.coverage_lists, args.tests,
                                     args.cover_points, args.first)
        self.logs = Path(args.coverage_logs)
        self.logs.mkdir(parents=True, exist_ok=True)
        self.builds = Path(args.coverage_dir) / "build"
        self.stream = open(args.runs, "w") if args.runs else None
        self.tally = run_tests.Tally(known, self.stream)
        self.start = time.monotonic()
        self.wall_start = time.time()
        env = dict(os.environ, AK_COVERAGE_DIR=str(Path(args.coverage_dir).resolve()))

        # Runs of one list wait for its first run, which makes the list's
        # testbench build, so no job sits on a build lock while others wait
        self.jobs = [run_tests.Job(name, command, "coverage", args.coverage_timeout, self.logs,
                                   run_tests.estimate(times, "coverage", name, group_of),
                                   env=dict(env, AK_COVERAGE_TEST=name),
                                   gate=run_tests.list_of((name, command, origin)))
                     for name, command, origin in chosen]
        self.gate_of = {job.name: job.gate for job in self.jobs}
        message = f"coverage runs: {len(self.jobs)} tests"
        print(message)
        if self.stream:
            self.stream.write(message + "\n")
        for message in self.errors:
            if self.stream:
                self.stream.write(f"FAIL {message}\n")

    def finish(self):
        tally = self.tally

        # Builds made in this run are recorded apart from the run that made
        # them, so that the run's own time stays the same whichever run builds
        made = {}
        for path in self.builds.glob("*/build.cpu"):
            words = path.read_text().split()
            if len(words) >= 3 and path.stat().st_mtime >= self.wall_start:
                made.setdefault(words[1], []).append((float(words[0]), words[2]))
        for index, (name, engine, seconds, cpu, verdict) in enumerate(list(tally.records)):
            for build_cpu, top in made.get(name, []):
                cpu -= build_cpu
                tally.records.append((f"coverage_{self.gate_of.get(name, 'run')}_{top}",
                                      "build", 0.0, build_cpu, "PASS"))
            tally.records[index] = (name, engine, seconds, max(cpu, 0.0), verdict)
        tally.write_times(self.logs / "times.txt")
        cpu = sum(record[3] for record in tally.records)
        line = (f"coverage runs: {tally.passed} passed, {tally.failed} failed, "
                f"{time.monotonic() - self.start:.0f} s, {cpu:.0f} s CPU")
        print(line)
        if self.stream:
            self.stream.write(line + "\n")
            self.stream.close()
        return 1 if self.errors or tally.failed else 0


def main():
    parser = options()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--dry-run", action="store_true", help="print the selection only")
    args = parser.parse_args()

    tests, errors = run_tests.read_lists()
    for origin, message in errors:
        print(f"FAIL {origin}: {message}")
    if args.dry_run:
        chosen, selection_errors = select(tests, args.coverage_lists, args.tests,
                                          args.cover_points, args.first)
        for message in selection_errors:
            print(f"FAIL {message}")
        print("\n".join(test[0] for test in chosen))
        return 1 if errors or selection_errors else 0

    known, _ = run_tests.read_known()
    group_of = {test[0]: run_tests.list_of(test) for test in tests}
    runs = Set(args, tests, known, run_tests.read_times(), group_of)
    for message in runs.errors:
        print(f"FAIL {message}")
    pool = run_tests.Pool(args.jobs, lambda job, result: runs.tally.add(job, result))
    pool.add(runs.jobs)
    pool.run()
    return runs.finish() | (1 if errors else 0)


if __name__ == "__main__":
    sys.exit(main())
