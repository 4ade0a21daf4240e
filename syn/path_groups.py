#!/usr/bin/env python3
# =============================================================================
# path_groups.py : group late timing endpoints by unit and register
# =============================================================================
"""Reads the one-line-per-endpoint timing report and groups its paths by
unit, start register and end register, with bit indexes folded."""

import argparse
import re
import sys

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
INSTANCE_INDEX = re.compile(r"\[(\d+)\]")

UNITS = {
    "u_vit": "ak_vit",
    "u_calu": "ak_calu",
    "u_bit": "ak_bit",
    "u_ctl": "ak_ctl",
    "u_sched": "ak_sched",
    "u_mem": "ak_mem",
    "u_cmac0": "ak_cmac",
    "u_cmac1": "ak_cmac",
    "u_dfe": "ak_dfe",
    "u_cfg": "ak_cfg",
    "u_dma": "ak_dma",
}


def register(pin):
    """Register or port name of a start or end pin, bit indexes folded."""
    name = pin.split("/")[0]
    name = name.split("$")[0]
    if "." not in name:
        return "port " + re.sub(r"\[\d+\]$", "", name)
    name = re.sub(r"\[\d+\]$", "", name)
    return INSTANCE_INDEX.sub("[*]", name)


def unit(pin):
    top = pin.split(".")[0].split("/")[0]
    return UNITS.get(top, "top")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("report")
    parser.add_argument("--margin", type=float, default=278.0)
    args = parser.parse_args()

    groups = {}
    bad = 0
    with open(args.report) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            match = ENDPOINT.match(line)
            if not match:
                bad += 1
                print(f"unparsed: {line}", file=sys.stderr)
                continue
            end, slack, start = match.group(1), float(match.group(2)), match.group(3)
            if slack >= args.margin:
                continue
            owner = unit(end) if unit(end) != "top" else unit(start)
            key = (owner, register(start), register(end))
            worst, count = groups.get(key, (slack, 0))
            groups[key] = (min(worst, slack), count + 1)

    # Worst first within each unit, units by their worst path
    by_unit = {}
    for (owner, start, end), (worst, count) in groups.items():
        by_unit.setdefault(owner, []).append((worst, count, start, end))
    order = sorted(by_unit, key=lambda name: min(row[0] for row in by_unit[name]))
    for owner in order:
        rows = sorted(by_unit[owner])
        ends = sum(row[1] for row in rows)
        print(f"{owner}: {ends} endpoints in {len(rows)} groups, worst {rows[0][0]:.1f} ps")
        for worst, count, start, end in rows:
            print(f"  {worst:8.1f} {count:6d}  {start} -> {end}")
    if bad:
        print(f"path_groups: {bad} lines not parsed", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
