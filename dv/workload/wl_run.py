#!/usr/bin/env python3
# =============================================================================
# wl_run.py : combined workload seeds against the reference receivers
# =============================================================================

import argparse
import concurrent.futures
import json
import re
import subprocess
import sys
from pathlib import Path

import wl_framing as fr
import wl_rx as rx

DMA_RE = re.compile(r"dma ctx (\d+) address ([0-9a-f]+) words (\d+) data ([0-9a-f]*)")
SYS_BASE = {0: 0x40000000, 1: 0x40100000}
SYS_SLOT = 0x2000
BANK_RE = re.compile(r"bank (\d) (\d+) length (\d+) data ([0-9a-f]*)")
RECORD_RE = re.compile(r"record (\d) (\d+) trig (\d+) stage (\d+) rate (\d+) crc (\d) length (\d+) cycles (\d+)")
BUDGET_RE = re.compile(r"budget unit (\w+) cycles (\d+) symbols (\d+)")
GROUP_RE = re.compile(r"group (\d+) misses (\d+) aborts (\d+) software_aborts (\d+) min_slack (-?\d+)")
SLACK_RE = re.compile(r"slack kind (\d+) min (-?\d+) count (\d+)")
KINDS = ("header", "symbol", "packet", "nb_header", "nb_burst")
STAGE_DONE = 5
NO_SLACK = 2147483647


def run_seed(case, out, program, engine, timeout):
    """Stimulus, reference, one run, and the verdict lines of one seed."""
    folder = Path(out) / case["name"]
    truth = fr.build(case, folder)
    expected = rx.receive_folder(folder)
    (folder / "expected.json").write_text(json.dumps(expected, indent=1))

    problems = []
    try:
        result = subprocess.run([engine, program, str(folder)], capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        result = subprocess.CompletedProcess([], 1, "", "")
        problems.append(f"run still going after {timeout} s")
    (folder / "run.log").write_text(result.stdout + result.stderr)
    misses = 0
    slack = None
    kinds = {}
    for line in result.stdout.splitlines():
        match = SLACK_RE.match(line)
        if match and int(match.group(3)) and int(match.group(1)) < len(KINDS):
            kinds[KINDS[int(match.group(1))]] = int(match.group(2))
            # A negative slack is a deadline missed by the program's own
            # measure, which the watchdog does not see once a detect has
            # re-armed the group.
            if int(match.group(2)) < 0:
                problems.append(f"{KINDS[int(match.group(1))]} deadline missed by {-int(match.group(2))} cycles")
        match = GROUP_RE.match(line)
        if match:
            misses += int(match.group(2))
            value = int(match.group(5))
            if value != NO_SLACK:
                slack = value if slack is None else min(slack, value)
        if line.startswith("FAIL"):
            problems.append(line[5:])
    if result.returncode and not problems:
        problems.append(f"run exited with {result.returncode}")
    if "END" not in result.stdout.splitlines() and not problems:
        problems.append("run ended without its report")

    # Every payload the reference delivers must reach system memory, and no
    # payload that was not sent. A record names its slot of system memory.
    records = [m.groups() for m in map(RECORD_RE.match, result.stdout.splitlines()) if m]
    memory = {}
    for match in map(DMA_RE.match, result.stdout.splitlines()):
        if match:
            memory[int(match.group(2), 16)] = bytes.fromhex(match.group(4))
    for stream, key, events in ((0, "ofdm", "packets"), (1, "nb", "bursts")):
        if key not in expected:
            continue
        wanted = {f["payload"] for f in expected[key]["found"] if f.get("crc_ok")}
        sent = [e["payload"] for e in truth[key][events]]
        delivered = []
        for record in records:
            if int(record[0]) != stream or int(record[3]) != STAGE_DONE or not int(record[5]):
                continue
            address = SYS_BASE[stream] + SYS_SLOT * int(record[1])
            data = memory.get(address)
            if data is None:
                problems.append(f"{key}: packet {record[1]} passed its CRC but reached no system memory")
                continue
            delivered.append(data[:int(record[6])].hex())
        # A design without a DMA unit leaves the payload in its bank, where
        # the testbench reads it; it is compared, and the seed still fails.
        for match in map(BANK_RE.match, result.stdout.splitlines()):
            if match and int(match.group(1)) == stream:
                delivered.append(bytes.fromhex(match.group(4))[:int(match.group(3))].hex())
                problems.append(f"{key}: payload of packet {match.group(2)} read from its bank, "
                                "because the design has no DMA unit")
        for payload in sorted(wanted - set(delivered)):
            problems.append(f"{key}: payload of {len(payload) // 2} bytes that the reference delivers is missing")
        for payload in sorted(set(delivered)):
            if payload not in sent:
                problems.append(f"{key}: delivered a payload of {len(payload) // 2} bytes that was not sent")
            elif delivered.count(payload) > sent.count(payload):
                problems.append(f"{key}: delivered a payload of {len(payload) // 2} bytes more often than sent")
    for line in result.stdout.splitlines():
        if line.startswith("NOTE") and "DMA" in line:
            problems.append("the model has no DMA unit, so payloads were moved by the run driver")
    if misses:
        problems.append(f"{misses} deadline misses")
    budget = {}
    for match in map(BUDGET_RE.match, result.stdout.splitlines()):
        if match:
            budget[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    return case["name"], misses, slack, problems, len(truth.get("ofdm", {}).get("packets", [])), budget, kinds


def main():
    parser = argparse.ArgumentParser(description="combined workload runs")
    parser.add_argument("--program", required=True, help="receive program ELF")
    parser.add_argument("--engine", required=True, help="run command taking PROGRAM and a stimulus folder")
    parser.add_argument("--out", default="build/workload/run")
    parser.add_argument("--seeds", default="0:200", help="FIRST:END, or a case file")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="seconds a run may take")
    args = parser.parse_args()

    if ":" in args.seeds:
        first, end = (int(v) for v in args.seeds.split(":"))
        cases = [fr.seed_case(n) for n in range(first, end)]
    else:
        cases = [fr.load_case(args.seeds)]

    failed = 0
    total_misses = 0
    budgets = {}
    smallest = None
    smallest_kind = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_seed, case, args.out, args.program, args.engine, args.timeout) for case in cases]
        for future in futures:
            name, misses, slack, problems, packets, budget, kinds = future.result()
            for kind, value in kinds.items():
                smallest_kind[kind] = min(value, smallest_kind.get(kind, value))
            for unit, (cycles, symbols) in budget.items():
                total = budgets.setdefault(unit, [0, 0])
                total[0] += cycles
                total[1] += symbols
            total_misses += misses
            if slack is not None:
                smallest = slack if smallest is None else min(smallest, slack)
            verdict = "FAIL" if problems else "PASS"
            failed += bool(problems)
            slack_text = "none" if slack is None else str(slack)
            kind_text = ", ".join(f"{kind} {kinds[kind]}" for kind in KINDS if kind in kinds)
            print(f"{verdict} {name}: {packets} packets, misses {misses}, smallest slack {slack_text}"
                  + (f" ({kind_text})" if kind_text else "")
                  + (f": {'; '.join(problems)}" if problems else ""))
            sys.stdout.flush()
    print(f"workload: {len(cases) - failed} of {len(cases)} seeds passed, {total_misses} deadline misses, "
          f"smallest slack {'none' if smallest is None else smallest} cycles")
    if smallest_kind:
        print("smallest slack by deadline: " + ", ".join(
            f"{kind} {smallest_kind[kind]}" for kind in KINDS if kind in smallest_kind))
    names = {"0": "CMAC0", "1": "CMAC1", "2": "CALU", "3": "VIT", "4": "BIT", "5": "DMA", "ctl": "CTL"}
    budgets = {unit: value for unit, value in budgets.items() if value[1]}
    if budgets:
        print("OFDM cycles per transformed symbol, as the run timed the jobs: " + ", ".join(
            f"{names.get(unit, unit)} {cycles / max(symbols, 1):.0f}" for unit, (cycles, symbols) in budgets.items()))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
