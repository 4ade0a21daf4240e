#!/usr/bin/env python3
# =============================================================================
# system_check.py : system run of the standalone driver against NumPy
# =============================================================================

import pathlib
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "model"
CASES = ROOT / "dv" / "tests" / "cases" / "model"


def main():
    run = subprocess.run([str(BUILD / "ak_model_main"), "--system", "--setup", str(CASES / "sys_calu.setup"),
                          "--dump", "2:0:16", str(BUILD / "sys_calu.elf")], capture_output=True, text=True,
                         timeout=60)
    if run.returncode != 0:
        print(f"system_check: driver exit {run.returncode}: {run.stderr.strip()}")
        return 1
    banks = {}
    slots = {}
    for line in run.stdout.splitlines():
        field = line.split()
        if field[0] == "bank":
            banks[int(field[2])] = int(field[3], 16)
        elif field[0] == "slot":
            slots[(int(field[1]), int(field[2]))] = int(field[3], 16)
    k = np.arange(16)
    want = (k + 3) | (k + 2) << 16
    got = np.array([banks.get(i, -1) for i in range(16)])
    failures = 0
    if not np.array_equal(got, want):
        print(f"system_check: bank 2 {got} differs from {want}")
        failures += 1
    if slots.get((0, 0)) != 0x80000002:
        print(f"system_check: slot 0 of context 0 is {slots.get((0, 0))}, expected 0x80000002")
        failures += 1
    print(f"system_check: {failures} failure(s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
