#!/usr/bin/env python3
# =============================================================================
# coverage_runs.py : test selection and runs for the coverage build
# =============================================================================

import argparse
import concurrent.futures
import fnmatch
import sys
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lists", required=True, help="comma-separated lists run whole")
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
    wanted = set(args.lists.split(","))
    chosen = [test for test in tests if Path(test[2].split(":")[0]).stem in wanted]
    names = {test[0] for test in chosen}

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

    if args.dry_run:
        print("\n".join(test[0] for test in chosen))
        return 1 if errors else 0

    logs = Path(args.logs)
    logs.mkdir(parents=True, exist_ok=True)
    print(f"coverage runs: {len(chosen)} tests")
    sys.stdout.flush()
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_tests.run_one, name, command, args.timeout, logs)
                   for name, command, _ in chosen]
        for future in concurrent.futures.as_completed(futures):
            name, verdict, detail, seconds = future.result()
            passed += verdict == "PASS"
            failed += verdict != "PASS"
            tail = "" if verdict == "PASS" else f"  {detail}, log {logs / name}.log"
            print(f"{verdict} {name:40s} {seconds:6.1f} s{tail}")
            sys.stdout.flush()
    print(f"{passed} passed, {failed} failed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
