#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : line and branch coverage of the RTL
# =============================================================================

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
EXCLUDE_RE = re.compile(r"^(rtl/\S+):(\d+)-(\d+)\s*:\s*(\S.*)$")


def fail(message):
    """Missing or unparsed input: exit 2, apart from a missed goal (exit 1)."""
    print(message, file=sys.stderr)
    sys.exit(2)


def read_points(folder):
    """Counts summed over runs and instances, keyed by source point."""
    files = sorted(Path(folder).glob("*.dat"))
    if not files:
        fail(f"coverage_report: no count files in {folder}")
    return read_points_of(files)


def read_points_of(files):
    points = defaultdict(int)
    spans = {}
    users = {}
    for path in files:
        for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
            if not raw.startswith("C '"):
                continue
            try:
                key, count = raw[3:].rsplit("' ", 1)
                fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
                count = int(count)
            except ValueError:
                fail(f"coverage_report: {path}:{number}: line does not parse")
            kind = fields.get("t", "")
            if kind == "user":
                label = fields.get("o", "")
                users[label] = users.get(label, 0) + count
                continue
            source = fields.get("f", "")
            if "/rtl/" in "/" + source:
                source = source[source.index("rtl/"):]
            else:
                continue
            if kind not in ("line", "branch"):
                continue
            point = (source, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
            points[point] += count
            spans[point] = fields.get("S", fields["l"])
    return points, spans, users


def read_exclusions(path):
    exclusions = defaultdict(list)
    if not path.exists():
        return exclusions
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = EXCLUDE_RE.match(line)
        if not match:
            fail(f"coverage_report: {path}:{number}: line does not parse")
        exclusions[match.group(1)].append((int(match.group(2)), int(match.group(3)), number))
    return exclusions


def read_passed(path):
    """Names of the tests that passed in the coverage run."""
    if not path.exists():
        fail(f"coverage_report: run summary {path} not found")
    passed = set()
    for raw in path.read_text().splitlines():
        words = raw.split()
        if len(words) >= 2 and words[0] == "PASS":
            passed.add(words[1])
    return passed


def read_cover_points(path):
    """(name, [(kind, argument)]) for every cover point of the plan."""
    if not path.exists():
        fail(f"coverage_report: cover point table {path} not found")
    table = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        name, _, rest = line.partition(":")
        items = [item.partition(":") for item in rest.split()]
        if not name or not items or any(kind not in ("pass", "cover") or not arg
                                        for kind, _, arg in items):
            fail(f"coverage_report: {path}:{number}: line does not parse")
        table.append((name.strip(), [(kind, arg) for kind, _, arg in items]))
    return table


def span_lines(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="folder of count files")
    parser.add_argument("--exclude", default=str(ROOT / "dv/tests/coverage_exclude.txt"))
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--missed", help="write the missed lines and branches here")
    parser.add_argument("--runs", required=True, help="summary of the coverage run")
    parser.add_argument("--cover-points", default=str(ROOT / "dv/tests/cover_points.txt"))
    args = parser.parse_args()

    points, spans, users = read_points(args.data)
    exclusions = read_exclusions(Path(args.exclude))

    used = set()

    def excluded(source, line):
        for low, high, number in exclusions.get(source, []):
            if low <= line <= high:
                used.add(number)
                return True
        return False

    line_hit = defaultdict(dict)
    branch = defaultdict(lambda: [0, 0])
    missed = []
    for point, count in points.items():
        source, line, _, kind, comment = point
        if excluded(source, line):
            continue
        if kind == "branch":
            branch[source][1] += 1
            if count:
                branch[source][0] += 1
            else:
                missed.append(f"{source}:{line}: branch {comment}")
            continue
        for covered in span_lines(spans[point]):
            if not excluded(source, covered):
                line_hit[source][covered] = line_hit[source].get(covered, False) or count > 0

    units = defaultdict(lambda: [0, 0, 0, 0])
    for source in sorted(set(line_hit) | set(branch)):
        unit = source.split("/")[1]
        hit = sum(1 for value in line_hit[source].values() if value)
        units[unit][0] += hit
        units[unit][1] += len(line_hit[source])
        units[unit][2] += branch[source][0]
        units[unit][3] += branch[source][1]
        missed += [f"{source}:{line}: line" for line, value in sorted(line_hit[source].items())
                   if not value]

    total = [0, 0, 0, 0]
    print(f"{'unit':8s} {'lines':>15s} {'branches':>15s}")
    for unit, (lh, lt, bh, bt) in sorted(units.items()):
        print(f"{unit:8s} {lh:6d}/{lt:6d} {100 * lh / max(lt, 1):5.1f}% "
              f"{bh:6d}/{bt:6d} {100 * bh / max(bt, 1):5.1f}%")
        total = [a + b for a, b in zip(total, (lh, lt, bh, bt))]
    line_pct = 100 * total[0] / max(total[1], 1)
    branch_pct = 100 * total[2] / max(total[3], 1)
    print(f"{'total':8s} {total[0]:6d}/{total[1]:6d} {line_pct:5.1f}% "
          f"{total[2]:6d}/{total[3]:6d} {branch_pct:5.1f}%")
    if args.missed:
        Path(args.missed).write_text("\n".join(sorted(missed)) + "\n")

    met = line_pct >= args.goal and branch_pct >= args.goal
    print(f"coverage: {'met' if met else 'NOT MET'}, goal {args.goal:.0f}% of lines and branches")

    # Exclusions that match no point are stale
    stale = [number for ranges in exclusions.values() for _, _, number in ranges
             if number not in used]
    for number in sorted(stale):
        print(f"exclusion at line {number} of {args.exclude} matches no point")

    # Cover points of the test plan
    passed = read_passed(Path(args.runs))
    missed_points = 0
    print("cover points:")
    for name, items in read_cover_points(Path(args.cover_points)):
        lacking = []
        for kind, arg in items:
            if kind == "pass" and not any(fnmatch.fnmatch(test, arg) for test in passed):
                lacking.append(f"no test {arg} passed")
            if kind == "cover" and users.get(arg, 0) == 0:
                lacking.append(f"{arg} not counted")
        missed_points += bool(lacking)
        state = "hit" if not lacking else "MISSED (" + ", ".join(lacking) + ")"
        print(f"  {name:40s} {state}")
    print(f"cover points: {missed_points} missed")
    return 0 if met and not stale and not missed_points else 1


if __name__ == "__main__":
    sys.exit(main())
