#!/usr/bin/env python3
# =============================================================================
# run_tests.py : parallel runner for the test lists
# =============================================================================

import argparse
import concurrent.futures
import fnmatch
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
LISTS = ROOT / "dv" / "tests" / "lists"
KNOWN = ROOT / "dv" / "tests" / "known_issues.txt"
LOGS = ROOT / "build" / "tests"
TIMEOUT_S = 180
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


# -----------------------------------------------------------------------------
# Running
# -----------------------------------------------------------------------------

def run_one(name, command, timeout, logs):
    log = logs / f"{name}.log"
    start = time.monotonic()
    with open(log, "w") as out:
        out.write(f"# {command}\n")
        out.flush()
        proc = subprocess.Popen(["bash", "-c", command], cwd=ROOT,
                                stdin=subprocess.DEVNULL, stdout=out,
                                stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            status = proc.wait(timeout=timeout)
            verdict = "PASS" if status == 0 else "FAIL"
            detail = "" if status == 0 else f"exit {status}"
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            verdict, detail = "FAIL", f"timed out after {timeout} s"
            out.write(f"\n# timed out after {timeout} s\n")
    return name, verdict, detail, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--filter", default=None,
                        help="glob on test names")
    parser.add_argument("--timeout", type=int, default=TIMEOUT_S)
    parser.add_argument("--lists", default=None,
                        help="comma-separated list names, all lists if absent")
    parser.add_argument("--logs", default=str(LOGS), help="folder of the run logs")
    args = parser.parse_args()
    logs = Path(args.logs)

    only = set(args.lists.split(",")) if args.lists else None
    tests, errors = read_lists(only)
    known, known_errors = read_known()
    errors += known_errors
    if args.filter:
        tests = [t for t in tests if fnmatch.fnmatch(t[0], args.filter)]

    logs.mkdir(parents=True, exist_ok=True)
    passed = failed = known_failed = 0

    # Parse errors
    for origin, message in errors:
        print(f"FAIL {origin}: {message}")
        failed += 1

    if not tests:
        print("FAIL no test found in dv/tests/lists")
        failed += 1

    # Test runs
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, name, command, args.timeout, logs)
                   for name, command, _ in tests]
        for future in concurrent.futures.as_completed(futures):
            name, verdict, detail, seconds = future.result()
            timing = f"{seconds:6.1f} s"
            if verdict == "PASS":
                passed += 1
                if name in known:
                    print(f"PASS {name:40s} {timing}  (listed as known issue, now passes)")
                else:
                    print(f"PASS {name:40s} {timing}")
            elif name in known:
                known_failed += 1
                print(f"KNOWN {name:39s} {timing}  {detail}: {known[name]}")
            else:
                failed += 1
                print(f"FAIL {name:40s} {timing}  {detail}, log {logs / name}.log")
            sys.stdout.flush()

    # Known issues that name no test
    names = {t[0] for t in tests}
    if not args.filter and not only:
        for name in sorted(set(known) - names):
            print(f"NOTE known issue {name} names no test in the lists")

    if known_failed:
        print(f"{known_failed} known issues failed as listed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
