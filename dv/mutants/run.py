#!/usr/bin/env python3
# =============================================================================
# run.py : run the mutant table against copies of the RTL
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
OUT = ROOT / "build" / "mutants"
TIMEOUT_S = 180
LINE_RE = re.compile(r"^([A-Za-z0-9][A-Za-z0-9_.+-]*)\s*:\s*(\S.*)$")


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------

def read_table(path):
    rows = []
    header = None
    for raw in path.read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if header is None:
            header = fields
            continue
        fields += [""] * (len(header) - len(fields))
        rows.append(dict(zip(header, fields)))
    return rows


def read_tests(root):
    tests = {}
    for path in sorted((root / "dv" / "tests" / "lists").glob("*.list")):
        for raw in path.read_text().splitlines():
            match = LINE_RE.match(raw.strip())
            if match and not raw.strip().startswith("#"):
                tests[match.group(1)] = match.group(2)
    return tests


def project_files():
    listed = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"],
                            cwd=ROOT, capture_output=True, text=True, check=True)
    return [name for name in listed.stdout.splitlines()
            if name and not name.startswith("build/")]


# -----------------------------------------------------------------------------
# Copy, apply, run
# -----------------------------------------------------------------------------

def make_copy(target, files):
    if target.exists():
        shutil.rmtree(target)
    for name in files:
        source = ROOT / name
        if source.is_file():
            dest = target / name
            dest.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, dest)


def apply_row(copy, row):
    """Apply the row's fault in the copy. Return None or the reason it can't."""
    path = copy / row["file"]
    if not path.exists():
        return "file gone"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    old, new = row["old"], row["new"]
    if not (0 < number <= len(lines) and lines[number - 1].strip() == old):
        hits = [i for i, text in enumerate(lines, 1) if text.strip() == old]
        if len(hits) != 1:
            return "line gone"
        number = hits[0]
    text = lines[number - 1]
    lines[number - 1] = text.replace(old, new, 1)
    path.write_text("".join(lines))
    return None


def run_command(command, cwd, log, timeout, env=None):
    with open(log, "a") as out:
        out.write(f"# {command}\n")
        out.flush()
        proc = subprocess.Popen(["bash", "-c", command], cwd=cwd, env=env,
                                stdin=subprocess.DEVNULL, stdout=out,
                                stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            out.write(f"\n# timed out after {timeout} s\n")
            return None


def build_check(copy, log):
    """The mutated design must still read without error."""
    command = "slang --quiet --top ak_top -f rtl/ak_top.f"
    return run_command(command, copy, log, TIMEOUT_S) == 0


def run_row(row, files, timeout):
    name = row["id"]
    copy = OUT / name
    log = OUT / f"{name}.log"
    log.write_text("")
    make_copy(copy, files)
    reason = apply_row(copy, row)
    if reason:
        return name, "NO-VERDICT", reason
    tests = read_tests(copy)
    if row["test"] not in tests:
        return name, "NO-VERDICT", f"test {row['test']} not in the lists"
    if not build_check(copy, log):
        return name, "NO-VERDICT", "does not build"
    # The simulator wrapper records each run. Only a test that fails with
    # every simulation built and run to its end is a kill: a design the
    # simulator refuses, a simulator stopped without a status and a
    # wall-clock time-out leave the row without a verdict.
    record = OUT / f"{name}.record"
    record.write_text("")
    env = dict(os.environ, AK_SIM_RECORD=str(record))
    status = run_command(tests[row["test"]], copy, log, timeout, env)
    runs = record.read_text().split()
    if status is None:
        return name, "NO-VERDICT", f"wall-clock time-out after {timeout} s"
    if "build-failed" in runs:
        return name, "NO-VERDICT", "the simulator refused the mutated design"
    if "no-status" in runs:
        return name, "NO-VERDICT", "a simulation ended without a status"
    if status != 0:
        return name, "KILLED", f"{row['test']} exit {status}"

    # A survivor with an equivalence proof of its own is no waiver
    proof = f"mutant_{name}_equivalent"
    if row["test"] == proof:
        return name, "EQUIVALENT", proof
    if proof in tests:
        if run_command(tests[proof], copy, log, timeout) == 0:
            return name, "EQUIVALENT", proof
        return name, "SURVIVED", f"{row['test']}, and {proof} fails"
    return name, "SURVIVED", row["test"]


def run_baseline(test, files, timeout):
    copy = OUT / "baseline"
    log = OUT / f"baseline.{test}.log"
    log.write_text("")
    tests = read_tests(copy)
    if test not in tests:
        return test, False
    return test, run_command(tests[test], copy, log, timeout) == 0


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--id", action="append", default=[],
                        help="run only these rows")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=TIMEOUT_S)
    parser.add_argument("--no-baseline", action="store_true")
    parser.add_argument("--check", action="store_true",
                        help="only apply each row and build, run no test")
    args = parser.parse_args()

    if not args.table.exists():
        print(f"mutants: {args.table} not found")
        print("0 killed, 0 proved equivalent, 0 survived")
        return 1
    rows = read_table(args.table)
    if args.id:
        wanted = {name for item in args.id for name in item.split(",")}
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("mutants: no rows to run")
        print("0 killed, 0 proved equivalent, 0 survived")
        return 1

    OUT.mkdir(parents=True, exist_ok=True)
    files = project_files()

    # Rows that do not apply or build leave the table, which this shows
    if args.check:
        def check(row):
            copy = OUT / row["id"]
            log = OUT / f"{row['id']}.log"
            log.write_text("")
            make_copy(copy, files)
            reason = apply_row(copy, row)
            if not reason and row["test"] not in read_tests(copy):
                reason = f"test {row['test']} not in the lists"
            if not reason and not build_check(copy, log):
                reason = "does not build"
            return row["id"], reason
        bad = 0
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            for name, reason in pool.map(check, rows):
                print(f"{'BAD' if reason else 'OK':4s} {name} {reason or ''}")
                bad += bool(reason)
        print(f"{len(rows) - bad} rows apply and build, {bad} do not")
        return 1 if bad else 0

    # Each test must pass on the unchanged RTL, or its kills mean nothing
    bad_tests = set()
    if not args.no_baseline:
        make_copy(OUT / "baseline", files)
        tests = sorted({row["test"] for row in rows})
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            for test, ok in pool.map(lambda t: run_baseline(t, files, args.timeout), tests):
                if not ok:
                    print(f"BASELINE-FAIL {test}")
                    bad_tests.add(test)

    results = {}
    runnable = [row for row in rows if row["test"] not in bad_tests]
    for row in rows:
        if row["test"] in bad_tests:
            results[row["id"]] = ("NO-VERDICT", f"{row['test']} fails without the mutant")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, row, files, args.timeout) for row in runnable]
        for future in concurrent.futures.as_completed(futures):
            name, verdict, detail = future.result()
            results[name] = (verdict, detail)

    killed = equivalent = survived = unresolved = waived = 0
    with open(OUT / "results.tsv", "w") as out:
        for row in rows:
            verdict, detail = results[row["id"]]
            note = ""
            if verdict == "KILLED":
                killed += 1
            elif verdict == "EQUIVALENT":
                equivalent += 1
            elif verdict == "SURVIVED":
                survived += 1
                if row.get("waiver"):
                    waived += 1
                    note = f" (waived: {row['waiver']})"
            else:
                unresolved += 1
            print(f"{verdict:10s} {row['id']} {row['file']}:{row['line']} "
                  f"{row['operator']}  {detail}{note}")
            out.write(f"{row['id']}\t{verdict}\t{detail}\n")

    if waived > 2:
        print(f"mutants: {waived} survivors waived, at most 2 may be")
    if unresolved:
        print(f"{unresolved} mutants without a verdict")
    print(f"{killed} killed, {equivalent} proved equivalent, {survived} survived")
    failed = (survived - min(waived, 2)) > 0 or unresolved > 0 or waived > 2
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
