#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : line and branch coverage of the RTL
# =============================================================================

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
EXCLUDE_RE = re.compile(r"^(rtl/\S+):(\d+)-(\d+)\s*:\s*(\S.*)$")


def read_points(folder):
    """Counts summed over runs and instances, keyed by source point."""
    points = defaultdict(int)
    spans = {}
    files = sorted(Path(folder).glob("*.dat"))
    if not files:
        sys.exit(f"coverage_report: no count files in {folder}")
    for path in files:
        for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
            if not raw.startswith("C '"):
                continue
            try:
                key, count = raw[3:].rsplit("' ", 1)
                fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
                count = int(count)
            except ValueError:
                sys.exit(f"coverage_report: {path}:{number}: line does not parse")
            source = fields.get("f", "")
            if "/rtl/" in "/" + source:
                source = source[source.index("rtl/"):]
            else:
                continue
            kind = fields.get("t", "")
            if kind not in ("line", "branch"):
                continue
            point = (source, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
            points[point] += count
            spans[point] = fields.get("S", fields["l"])
    return points, spans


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
            sys.exit(f"coverage_report: {path}:{number}: line does not parse")
        exclusions[match.group(1)].append((int(match.group(2)), int(match.group(3))))
    return exclusions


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
    args = parser.parse_args()

    points, spans = read_points(args.data)
    exclusions = read_exclusions(Path(args.exclude))

    def excluded(source, line):
        return any(low <= line <= high for low, high in exclusions.get(source, []))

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
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
