#!/usr/bin/env python3
# =============================================================================
# ber.py : bit-error rate of the decoder against a floating-point decoder
# =============================================================================
"""Bit-error rate over AWGN for every puncturing rate at several Eb/N0 points.

Each block is a terminated 1,000-step block of random bits, BPSK over AWGN,
quantized to 6-bit soft values at 8 per unit amplitude. The blocks are run
through ak_vit in the unit testbench, which checks every output word against
vit_model.py, and the bits that the design wrote are counted against the
source. The reference is a floating-point Viterbi decoder of the same code
with unquantized inputs and a traceback over the whole block. At every point
the design must make no more bit errors at Eb/N0 x than the reference makes
at x - MARGIN_DB on the same number of bits.

Usage: ber.py OUTDIR [--seed N] [--blocks N] [--quick]
"""

import argparse
import math
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_case  # noqa: E402
import vit_model as vm  # noqa: E402

STEPS = 1000
SCALE = 8.0
MARGIN_DB = 0.5
GENS = (0x5B, 0x79)

# Eb/N0 points in dB for each rate, where the reference makes 1e-2 to 1e-4
POINTS = {
    "1/2": (1.5, 2.0, 2.5),
    "2/3": (2.5, 3.0, 3.5),
    "3/4": (3.0, 3.5, 4.0),
    "5/6": (3.5, 4.0, 4.5),
}
RATE = {"1/2": 0.5, "2/3": 2 / 3, "3/4": 0.75, "5/6": 5 / 6}


def float_viterbi(y, pattern, steps):
    """Maximum-correlation decoder with whole-block traceback from state 0."""
    period, keep0, keep1 = pattern
    y0 = np.zeros(steps)
    y1 = np.zeros(steps)
    k = 0
    for t in range(steps):
        i = t % period
        if (keep0 >> i) & 1:
            y0[t] = y[k]
            k += 1
        if (keep1 >> i) & 1:
            y1[t] = y[k]
            k += 1
    states = np.arange(64)
    prev = [((states & 31) << 1) | b for b in (0, 1)]
    label = [[np.array([vm.parity(((s << 1) | b) & g) for s in states]) for g in GENS] for b in (0, 1)]
    metric = np.full(64, -1e9)
    metric[0] = 0.0
    decisions = np.zeros((steps, 64), dtype=np.int8)
    for t in range(steps):
        cand = []
        for b in (0, 1):
            c0, c1 = label[b]
            cand.append(metric[prev[b]] + (1 - 2 * c0) * y0[t] + (1 - 2 * c1) * y1[t])
        pick = cand[1] > cand[0]
        decisions[t] = pick
        metric = np.where(pick, cand[1], cand[0])
    bits = np.zeros(steps, dtype=np.int64)
    state = 0
    for t in range(steps - 1, -1, -1):
        bits[t] = state >> 5
        state = ((state << 1) & 63) | int(decisions[t, state])
    return bits


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("out")
    ap.add_argument("--seed", type=int, default=5)
    ap.add_argument("--blocks", type=int, default=20)
    ap.add_argument("--quick", action="store_true", help="middle point of each rate only")
    args = ap.parse_args()
    rng = np.random.default_rng(args.seed)
    if not args.quick and args.blocks * 3 > 250:
        print("ber: at most 83 blocks per point fit one testbench run")
        return 1

    points = []
    for name, ebn0s in POINTS.items():
        # One testbench run per rate keeps each case within the testbench's
        # job and preload arrays
        case = gen_case.Case(args.seed)
        case.watchdog = 0
        pattern = vm.PATTERNS[name]
        bank = 0
        rate_points = []
        for ebn0 in (ebn0s[1:2] if args.quick else ebn0s):
            sigma = math.sqrt(1.0 / (2.0 * RATE[name] * 10 ** (ebn0 / 10.0)))
            sigma_ref = math.sqrt(1.0 / (2.0 * RATE[name] * 10 ** ((ebn0 - MARGIN_DB) / 10.0)))
            ref_errors = 0
            jobs = []
            for _ in range(args.blocks):
                bits = list(rng.integers(0, 2, STEPS))
                bits[-6:] = [0] * 6
                coded = vm.puncture(vm.encode(bits, *GENS), pattern)
                noise = rng.normal(0, 1.0, len(coded))
                y = (1 - 2 * np.array(coded, dtype=float)) + sigma * noise
                y_ref = (1 - 2 * np.array(coded, dtype=float)) + sigma_ref * noise
                ref = float_viterbi(y_ref, pattern, STEPS)
                ref_errors += int(np.sum(ref != np.array(bits)))
                soft = vm.quantize(y * SCALE, 1.0)
                d0 = vm.Desc(bank % 2, 0, (len(soft) + 3) // 4)
                d1 = vm.Desc(2 + bank % 2, 0, 40, dir_write=1)
                bank += 1
                param = vm.make_param(*GENS, 1, 1, 0, 0, 0, STEPS, 900, pattern)
                job = case.add_job(param, d0, d1, 1, soft=soft, wait=1)
                jobs.append((job, bits))
            rate_points.append((name, ebn0, jobs, ref_errors))

        out = os.path.join(args.out, "rate_" + name.replace("/", "_"))
        os.makedirs(out, exist_ok=True)
        case.write(out)
        log = os.path.join(out, "sim.log")
        with open(log, "w") as f:
            status = subprocess.call(["tools/sim", "-f", "dv/unit/vit/tb_vit.f", "--top", "tb",
                                      "--seed", str(args.seed), f"+case={out}"],
                                     stdout=f, stderr=subprocess.STDOUT)
        with open(log) as f:
            passed = any(line.startswith("PASS:") for line in f)
        if status != 0 or not passed:
            print(f"ber: the design's run failed, see {log}")
            return 1
        points += [(case,) + point for point in rate_points]

    # The run checked every output word against the model, so the design's
    # bits are the model's expected words of each job.
    failed = 0
    print(f"{'rate':>5} {'Eb/N0':>6} {'design':>10} {'float at -' + str(MARGIN_DB) + ' dB':>18}  bits")
    for case, name, ebn0, jobs, ref_errors in points:
        errors = 0
        for job, bits in jobs:
            words = [v for _, v in case.expect[job[18]:job[18] + job[17]]]
            decoded = [(words[i // 32] >> (i % 32)) & 1 for i in range(STEPS)]
            errors += sum(a != b for a, b in zip(decoded, bits))
        total = len(jobs) * STEPS
        ok = errors <= ref_errors
        failed += not ok
        print(f"{name:>5} {ebn0:6.1f} {errors / total:10.2e} {ref_errors / total:18.2e}  {total}"
              + ("" if ok else "  worse than the reference"))
    print("ber: " + ("PASS" if failed == 0 else f"FAIL, {failed} points beyond the margin"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
