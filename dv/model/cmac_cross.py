#!/usr/bin/env python3
# =============================================================================
# cmac_cross.py : model jobs against the MAC cluster unit-test expectations
# =============================================================================

# The unit testbench holds the RTL to the same expectations, so a match here
# ties the RTL to this model.

import argparse
import ctypes
import json
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
LIBRARY = ROOT / "build" / "model" / "libak_model.so"
CASES = ROOT / "dv" / "tests" / "cases" / "cmac"
GENERATOR = ROOT / "dv" / "unit" / "cmac"
BANK_BASE = 0x80000
SEEDS = {"amber": 11, "birch": 23}
HEADER_WORDS = 8
JOB_WORDS = 32
NO_CPL = 0xFF


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default="amber", choices=sorted(SEEDS))
    parser.add_argument("--unit", type=int, default=0, choices=(0, 1), help="CMAC0 or CMAC1")
    parser.add_argument("--cases", type=pathlib.Path, default=CASES, help="folder of the case files")
    parser.add_argument("--generator", type=pathlib.Path, default=GENERATOR, help="folder of gen_case.py")
    args = parser.parse_args()
    cases_dir, generator = args.cases, args.generator

    for needed in (LIBRARY, generator / "gen_case.py"):
        if not needed.exists():
            print(f"cmac_cross: {needed} missing", file=sys.stderr)
            return 2
    sys.dont_write_bytecode = True
    sys.path.insert(0, str(generator))
    import gen_case  # noqa: E402

    lib = ctypes.CDLL(str(LIBRARY))
    lib.ak_model_read_word.restype = ctypes.c_uint32
    failures = 0
    cases = sorted(cases_dir.glob("*.json"))
    if not cases:
        print("cmac_cross: no cases found", file=sys.stderr)
        return 2

    for path in cases:
        case = json.loads(path.read_text())
        words, init, expect, preload = gen_case.build(case, SEEDS[args.seed])
        compare = words[4]
        jobs = words[HEADER_WORDS:]

        # bank image
        for bank in range(16):
            for word in range(1024):
                lib.ak_model_load_word(BANK_BASE + 0x1000 * bank + 4 * word, gen_case.pack(init[bank, word]))

        checked = 0
        for index in range(words[0]):
            w = jobs[JOB_WORDS * index:JOB_WORDS * (index + 1)]
            if w[23]:
                start, count, bank, base = w[23], w[24], w[25], w[26]
                for k in range(count):
                    lib.ak_model_load_word(BANK_BASE + 0x1000 * bank + 4 * (base + k), preload[start - 1 + k])
            if w[15] == NO_CPL or w[18] or w[27]:
                continue
            desc = (ctypes.c_uint32 * 8)(*w[3:11])
            param = (ctypes.c_uint32 * 4)(w[1], w[31], 0, 0)
            result = (ctypes.c_uint32 * 2)()
            status = lib.ak_model_run_job(args.unit, w[0], w[2], desc, param, result)
            checked += 1
            if (status, result[0], result[1]) != (w[15], w[16], w[17]):
                print(f"FAIL {path.stem} job {index} op {w[0]}: model status {status} results "
                      f"{result[0]:08x} {result[1]:08x}, unit test expects {w[15]} {w[16]:08x} {w[17]:08x}")
                failures += 1

        # banks the unit test compares
        for bank in range(16):
            if not (compare >> bank) & 1:
                continue
            model = [lib.ak_model_read_word(BANK_BASE + 0x1000 * bank + 4 * k) for k in range(1024)]
            wanted = [gen_case.pack(expect[bank, k]) for k in range(1024)]
            bad = [k for k in range(1024) if model[k] != wanted[k]]
            if bad:
                print(f"FAIL {path.stem} bank {bank}: {len(bad)} words differ, first at {bad[0]} "
                      f"(model {model[bad[0]]:08x}, unit test {wanted[bad[0]]:08x})")
                failures += 1
        print(f"cmac_cross: {path.stem}: {checked} job(s) compared")

    print(f"cmac_cross: {failures} failure(s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
