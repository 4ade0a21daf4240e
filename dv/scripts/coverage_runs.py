#!/usr/bin/env python3
# =============================================================================
# coverage_runs.py : test selection and runs for the coverage build
# =============================================================================

import argparse
import concurrent.futures
import fnmatch
import sys
import threading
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


def list_of(test):
    return Path(test[2].split(":")[0]).stem


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lists", default="", help="comma-separated lists run whole")
    parser.add_argument("--tests", help="file naming the tests to run, one a line")
    parser.add_argument("--cover-points", help="also run the tests this table names")
    parser.add_argument("--first", action="store_true",
                        help="of the tests a cover point pattern names, run only the first")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--dry-run", action="store_true", help="print the selection only")
    args = parser.parse_args()

    tests, errors = run_tests.read_lists()
    for origin, message in errors:
        print(f"FAIL {origin}: {message}")
    wanted = set(filter(None, args.lists.split(",")))
    chosen = [test for test in tests if list_of(test) in wanted]
    names = {test[0] for test in chosen}

    # Tests named one a line
    if args.tests:
        by_name = {test[0]: test for test in tests}
        for number, raw in enumerate(Path(args.tests).read_text().splitlines(), 1):
            name = raw.split("#")[0].strip()
            if not name or name in names:
                continue
            if name not in by_name:
                print(f"FAIL {args.tests}:{number}: test {name} not in the lists")
                errors.append((name, "no test"))
                continue
            chosen.append(by_name[name])
            names.add(name)

    # Tests of the cover points outside those lists
    if args.cover_points:
        for pattern in cover_patterns(args.cover_points):
            matches = [test for test in tests if fnmatch.fnmatch(test[0], pattern)]
            if not matches:
                print(f"FAIL cover point pattern {pattern} names no test")
                errors.append((pattern, "no test"))
                continue
            if args.first and any(test[0] in names for test in matches):
                continue
            for test in matches[:1] if args.first else matches:
                if test[0] not in names:
                    chosen.append(test)
                    names.add(test[0])

    # Runs are taken list by list in turn, so that the first run of every
    # list, which waits for its testbench build, starts early
    by_list = {}
    for test in chosen:
        by_list.setdefault(list_of(test), []).append(test)
    queues = list(by_list.values())
    chosen = [queue[k] for k in range(max(map(len, queues), default=0))
              for queue in queues if k < len(queue)]

    if args.dry_run:
        print("\n".join(test[0] for test in chosen))
        return 1 if errors else 0

    logs = Path(args.logs)
    logs.mkdir(parents=True, exist_ok=True)
    print(f"coverage runs: {len(chosen)} tests")
    sys.stdout.flush()
    known, _ = run_tests.read_known()
    passed = failed = 0

    # A list's further runs wait until its first run has ended, so that no
    # job sits on the build lock of a testbench while runs of built ones wait
    pending = list(chosen)
    started, built = set(), set()
    ready = threading.Condition()

    def take():
        with ready:
            while pending:
                for index, test in enumerate(pending):
                    stem = list_of(test)
                    if stem in built or stem not in started:
                        started.add(stem)
                        return pending.pop(index)
                ready.wait()
            return None

    def work():
        results = []
        while (test := take()) is not None:
            name, command, _ = test
            results.append(run_tests.run_one(name, f"export AK_COVERAGE_TEST={name}; {command}",
                                             args.timeout, logs))
            with ready:
                built.add(list_of(test))
                ready.notify_all()
            report(results[-1])
        return results

    lock = threading.Lock()

    def report(result):
        nonlocal passed, failed
        name, verdict, detail, seconds = result
        tail = "" if verdict == "PASS" else f"  {detail}, log {logs / name}.log"
        with lock:
            if verdict == "PASS":
                passed += 1
            elif name in known:
                verdict = "KNOWN"
                tail += f": {known[name]}"
            else:
                failed += 1
            print(f"{verdict} {name:40s} {seconds:6.1f} s{tail}")
            sys.stdout.flush()

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for future in [pool.submit(work) for _ in range(max(1, args.jobs))]:
            future.result()
    print(f"{passed} passed, {failed} failed")
    return 1 if errors or failed else 0


if __name__ == "__main__":
    sys.exit(main())
