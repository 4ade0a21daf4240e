#!/usr/bin/env python3
# =============================================================================
# wl_budget.py : per-symbol unit time of OFDM data symbols
# =============================================================================

import argparse
import statistics
import sys
from collections import defaultdict, deque

OP_ISSUE = 0x7B
UNIT_NAMES = ["CMAC0", "CMAC1", "CALU", "VIT", "BIT", "DMA"]
CMAC_FFT = 1
CMAC_DOT = 2
UNIT_VIT = 3
# Architecture budget per OFDM symbol (architecture section 9)
BUDGET = {"CMAC0": 780, "CMAC1": 1080, "CALU": 450, "VIT": 1200, "BIT": 450, "CTL": 400}
SYMBOL_TARGET = 2304
# A longer gap after an instruction is a wait, not controller work
STALL_CAP = 16


def parse(path, contexts):
    """Retired instructions, job issues and completions of a retire trace."""
    retires = []
    issues = []
    completions = []
    with open(path) as trace:
        for line in trace:
            fields = line.split()
            if len(fields) < 4:
                continue
            time = int(fields[0])
            if fields[1] == "cpl":
                values = dict(field.split("=", 1) for field in fields[2:6])
                completions.append((time, int(values["unit"]), int(values["ctx"]), int(values["status"])))
                continue
            if not fields[2].startswith("pc="):
                continue
            ctx = int(fields[1][4:])
            insn = int(fields[3][5:], 16)
            retires.append((time, ctx))
            if insn & 0x7F == OP_ISSUE:
                issues.append((time, ctx, (insn >> 12) & 7, insn >> 25))
    return retires, issues, [c for c in completions if c[2] in contexts]


def job_intervals(issues, completions, contexts):
    """Busy interval of every job of the contexts, per unit: from its issue, or
    the unit's previous completion if later, to its completion."""
    pending = defaultdict(deque)
    for time, ctx, unit, _ in issues:
        if ctx in contexts:
            pending[(unit, ctx)].append(time)
    last = defaultdict(int)
    intervals = defaultdict(list)
    for time, unit, ctx, _ in sorted(completions):
        queue = pending[(unit, ctx)]
        if not queue:
            continue
        start = max(queue.popleft(), last[unit])
        last[unit] = time
        intervals[unit].append((start, time))
    return intervals


def data_windows(issues, front):
    """Start times of the transform batches of data symbols, grouped by packet.
    A batch is four FFT issues. The header batch is the last one before the
    front issues a Viterbi job, and a packet's data batches run until the
    front issues a dot product on CMAC1 for the next packet (the pilots'
    dot product of each symbol runs on CMAC0)."""
    batches = []
    count = 0
    events = []
    for time, ctx, unit, op in issues:
        if ctx != front:
            continue
        if unit in (0, 1) and op == CMAC_FFT:
            if count == 0:
                batches.append(time)
            count = (count + 1) % 4
            events.append(("fft", time))
        elif unit == UNIT_VIT:
            events.append(("vit", time))
        elif unit == 1 and op == CMAC_DOT:
            events.append(("dot", time))
    packets = []
    current = None
    header_seen = False
    last_batch = None
    count = 0
    for kind, time in events:
        if kind == "fft":
            if count == 0:
                last_batch = time
                if current is not None and header_seen:
                    current.append(time)
            count = (count + 1) % 4
        elif kind == "vit" and last_batch is not None:
            if not header_seen:
                header_seen = True
                current = []
                packets.append(current)
        elif kind == "dot":
            header_seen = False
            current = None
    return packets


def overlap(intervals, start, end):
    return sum(max(0, min(b, end) - max(a, start)) for a, b in intervals)


def main():
    parser = argparse.ArgumentParser(description="per-symbol unit time of OFDM data symbols")
    parser.add_argument("traces", nargs="+", help="retire.log files of workload runs")
    parser.add_argument("--contexts", default="0,1", help="contexts of the OFDM group")
    args = parser.parse_args()
    contexts = {int(c) for c in args.contexts.split(",")}
    front = min(contexts)

    rows = defaultdict(list)
    for path in args.traces:
        retires, issues, completions = parse(path, contexts)
        intervals = job_intervals(issues, completions, contexts)
        for packet in data_windows(issues, front):
            for start, end in zip(packet, packet[1:]):
                for unit, name in enumerate(UNIT_NAMES):
                    rows[name].append(overlap(intervals[unit], start, end))
                instructions = 0
                cycles = 0
                for k, (time, ctx) in enumerate(retires):
                    if start <= time < end and ctx in contexts:
                        instructions += 1
                        gap = retires[k + 1][0] - time if k + 1 < len(retires) else 1
                        cycles += gap if gap <= STALL_CAP else 1
                rows["CTL"].append(cycles)
                rows["instructions"].append(instructions)
                rows["symbol"].append(end - start)
    if not rows["symbol"]:
        print("FAIL no pair of consecutive data symbols found in the traces")
        return 1
    print(f"{len(rows['symbol'])} data symbol windows, target {SYMBOL_TARGET} cycles per symbol")
    print(f"{'unit':<13}{'median':>8}{'max':>8}{'budget':>8}")
    for name in UNIT_NAMES + ["CTL", "instructions", "symbol"]:
        values = rows[name]
        budget = BUDGET.get(name, "")
        print(f"{name:<13}{statistics.median(values):>8.0f}{max(values):>8}{budget:>8}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
