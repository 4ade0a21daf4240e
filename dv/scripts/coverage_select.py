#!/usr/bin/env python3
# =============================================================================
# coverage_select.py : cheapest coverage run set from per-test counts
# =============================================================================

import argparse
import fnmatch
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
sys.path.insert(0, str(ROOT / "dv"))
import coverage_report  # noqa: E402
import run_tests  # noqa: E402


def read_runs(path):
    """Seconds and verdict of every run in a coverage run summary.

    The CPU seconds are taken where the summary gives them, because they
    change far less with the machine's load than the wall clock.
    """
    runs = {}
    for raw in Path(path).read_text().splitlines():
        words = raw.split()
        if len(words) >= 4 and words[0] in ("PASS", "FAIL") and words[3] == "s":
            cpu = len(words) >= 7 and words[5] == "s" and words[6] == "CPU"
            runs[words[1]] = (words[0] == "PASS", float(words[4] if cpu else words[2]))
    if not runs:
        coverage_report.fail(f"coverage_select: no runs in {path}")
    return runs


def builds(folder):
    """Build keys of each test, and CPU seconds and maker of each build."""
    keys = defaultdict(set)
    for path in Path(folder).glob("*.dat"):
        test, _, rest = path.name.partition(".")
        keys[test].add(rest.split("_", 1)[0])
    costs = {}
    for path in (Path(folder).parent / "build").glob("*/build.cpu"):
        words = path.read_text().split()
        if len(words) < 2:
            coverage_report.fail(f"coverage_select: {path} does not parse")
        costs[path.parent.name] = (float(words[0]), words[1])
    return keys, costs


def test_points(folder, exclusions):
    """Covered line and branch points of each test, and every point seen."""
    covered = defaultdict(set)
    every = set()
    files = sorted(Path(folder).glob("*.dat"))
    if not files:
        coverage_report.fail(f"coverage_select: no count files in {folder}")
    for path in files:
        test = path.name.split(".", 1)[0]
        points, spans, _ = coverage_report.read_points_of([path])
        for point, count in points.items():
            source, line, _, kind, comment = point
            if kind == "branch":
                keys = [(source, line, "branch", comment)]
            else:
                keys = [(source, covered_line, "line", "")
                        for covered_line in coverage_report.span_lines(spans[point])]
            keys = [key for key in keys if not any(
                low <= key[1] <= high for low, high, _ in exclusions.get(key[0], []))]
            every.update(keys)
            if count:
                covered[test].update(keys)
    return covered, every


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="folder of per-test count files")
    parser.add_argument("--runs", required=True, help="summary of that coverage run")
    parser.add_argument("--cover-points", default=str(ROOT / "dv/tests/cover_points.txt"))
    parser.add_argument("--exclude", default=str(ROOT / "dv/tests/coverage_exclude.txt"))
    parser.add_argument("--lines", type=float, required=True, help="percent of lines to reach")
    parser.add_argument("--branches", type=float, required=True,
                        help="percent of branches to reach")
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    runs = read_runs(args.runs)
    exclusions = coverage_report.read_exclusions(Path(args.exclude))
    covered, every = test_points(args.data, exclusions)

    # A run's own time leaves out the build it happened to make. A testbench
    # build is charged to the first chosen run that needs it.
    keys, build_cpu = builds(args.data)
    for key, (seconds, maker) in build_cpu.items():
        if maker in runs:
            ok, total = runs[maker]
            runs[maker] = (ok, max(total - seconds, 0.0))
    used = set()

    def cost(name):
        return runs[name][1] + sum(build_cpu.get(key, (0.0, ""))[0]
                                   for key in keys[name] - used)

    def take(name):
        chosen.append(name)
        used.update(keys[name])
    lines_all = {key for key in every if key[2] == "line"}
    branches_all = every - lines_all

    # Tests that the cover points need: the fastest passing test of each
    # pattern, or the first test of the lists where none ran
    listed = [name for name, _, _ in run_tests.read_lists()[0]]
    chosen, unrun = [], []
    for _, items in coverage_report.read_cover_points(Path(args.cover_points)):
        for kind, pattern in items:
            if kind != "pass":
                continue
            matches = [name for name, (ok, _) in runs.items()
                       if ok and fnmatch.fnmatch(name, pattern)]
            if any(name in chosen for name in matches + unrun):
                continue
            if matches:
                take(min(matches, key=cost))
                continue
            named = [name for name in listed if fnmatch.fnmatch(name, pattern)]
            if not named:
                coverage_report.fail(f"coverage_select: no test for {pattern}")
            if named[0] not in unrun:
                unrun.append(named[0])

    # Then the passing run with the most new points per second, until both
    # figures are reached
    have = set().union(*(covered[name] for name in chosen))

    def reached():
        line_pct = 100 * len(have & lines_all) / len(lines_all)
        branch_pct = 100 * len(have & branches_all) / len(branches_all)
        return line_pct, branch_pct

    while True:
        line_pct, branch_pct = reached()
        if line_pct >= args.lines and branch_pct >= args.branches:
            break
        best, best_rate = None, 0.0
        for name, (ok, seconds) in runs.items():
            if not ok or name in chosen:
                continue
            rate = len(covered[name] - have) / max(cost(name), 1.0)
            if rate > best_rate:
                best, best_rate = name, rate
        if best is None:
            coverage_report.fail(f"coverage_select: {line_pct:.1f} % of lines and "
                                 f"{branch_pct:.1f} % of branches at most")
        take(best)
        have |= covered[best]

    line_pct, branch_pct = reached()
    seconds = (sum(runs[name][1] for name in chosen)
               + sum(build_cpu.get(key, (0.0, ""))[0] for key in used))
    total = (sum(seconds for _, seconds in runs.values())
             + sum(seconds for seconds, _ in build_cpu.values()))
    header = [
        "# " + "=" * 77,
        f"# {Path(args.output).name} : runs of make coverage-ci",
        "# " + "=" * 77,
        "# Generated by dv/scripts/coverage_select.py from the per-test counts of a",
        "# coverage run: the cover point tests, then the passing runs with the most",
        "# new lines and branches per second of run time, a testbench build counted",
        "# with the first run that needs it.",
        f"# Selection: {len(chosen)} of {len(runs)} runs, {seconds:.0f} of {total:.0f} CPU seconds",
        f"# of runs and builds, {line_pct:.1f} % of lines and {branch_pct:.1f} % of branches.",
    ]
    if unrun:
        header.append(f"# {len(unrun)} cover point tests had not run there and are added by name.")
    Path(args.output).write_text("\n".join(header + sorted(chosen + unrun)) + "\n")
    print(f"{len(chosen)} runs, {seconds:.0f} s, lines {line_pct:.1f} %, "
          f"branches {branch_pct:.1f} %")
    return 0


if __name__ == "__main__":
    sys.exit(main())
