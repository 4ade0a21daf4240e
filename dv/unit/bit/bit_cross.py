#!/usr/bin/env python3
# =============================================================================
# bit_cross.py : unit-test cases of ak_bit run through the reference model
# =============================================================================

# The unit testbench holds the RTL to the same expectations, so agreement here
# ties the RTL to the model. Jobs that are killed, reset or fault have no
# model result and are skipped, with their output words.

import argparse
import pathlib
import random
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.dont_write_bytecode = True

import gen_case  # noqa: E402

SCENARIOS = ["ops", "random", "refuse"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default="amber", choices=sorted(gen_case.SEEDS))
    args = parser.parse_args()

    try:
        import ak_job  # noqa: E402
        ak_job.library()
    except (ImportError, FileNotFoundError, OSError) as error:
        print(f"bit_cross: model not available: {error}", file=sys.stderr)
        return 2

    failures = 0
    checked = 0
    for scenario in SCENARIOS:
        rng = random.Random(gen_case.SEEDS[args.seed] * 1000 + sorted(gen_case.SCENARIOS).index(scenario))
        case = gen_case.Case(rng)
        gen_case.SCENARIOS[scenario](case, rng)
        image = np.array(case.init, dtype=np.uint32)
        for index, record in enumerate(case.jobs):
            op, params, valid = record[0], record[1:5], record[5]
            descs = [(record[6 + 2 * s], record[7 + 2 * s]) if valid >> s & 1 else None for s in range(4)]
            image, status, results = ak_job.run("bit", op, descs, params, image)
            expected = (record[16], record[17], record[18])
            if (status, results[0], results[1]) != expected:
                print(f"{scenario} {args.seed} job {index} op {op}: model {status} {results[0]:08x} "
                      f"{results[1]:08x}, expected {expected[0]} {expected[1]:08x} {expected[2]:08x}")
                failures += 1
            checked += 1
        expect = np.array(case.banks, dtype=np.uint32)
        care = np.array(case.care, dtype=bool)
        wrong = np.argwhere((image != expect) & care)
        for bank, word in wrong[:10]:
            print(f"{scenario} {args.seed} bank {bank} word {word}: model {image[bank, word]:08x}, "
                  f"expected {expect[bank, word]:08x}")
        failures += len(wrong)

    print(f"bit_cross {args.seed}: {checked} jobs, {failures} mismatches")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
