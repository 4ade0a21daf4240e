#!/usr/bin/env python3
# =============================================================================
# check_top.py : replay the firmware decode test on the job model
# =============================================================================
"""Check a vit_decode or vit_false_detect run folder: every job's output
words, the last saved state area and the result words against vit_model.py.

Usage: check_top.py RUN_DIR [--program NAME]
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import vit_model as vm  # noqa: E402

# Constants of the programs in dv/tests/cases/fw
IN_BANKS = (4, 5)
OUT_BANK = 6
STATE_OFF = 780
GENS = (0x5B, 0x79)
PROGRAMS = {
    "vit_decode": ((100, 900, 300), vm.PATTERNS["3/4"]),
    "vit_false_detect": ((200, 400, 300), vm.PATTERNS["1/2"]),
}


def read_hex(path):
    with open(path) as f:
        return [int(line, 16) for line in f if line.strip()]


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("run")
    ap.add_argument("--program", choices=sorted(PROGRAMS), default="vit_decode")
    args = ap.parse_args()
    run = args.run
    steps_of, pattern = PROGRAMS[args.program]
    out = read_hex(os.path.join(run, "vit_out.hex"))
    rec = read_hex(os.path.join(run, "vit_rec.hex"))
    mbox = read_hex(os.path.join(run, "vit_mbox.hex"))
    first_word = mbox[13:17]
    image = {}
    errors = 0
    base = 0
    for j, steps in enumerate(steps_of):
        bank = IN_BANKS[j % 2]
        words = first_word[j + 1] - first_word[j]
        for w in range(words):
            image[(bank, w)] = rec[first_word[j] + w]
        last = j == len(steps_of) - 1
        param = vm.make_param(GENS[0], GENS[1], int(j == 0), int(last), int(j != 0), 0, 0, steps,
                              STATE_OFF, pattern)
        status, r0, r1, writes = vm.decode_job(1, 3, vm.Desc(bank, 0, words),
                                               vm.Desc(OUT_BANK, base, 40, dir_write=1),
                                               param, lambda b, w: image.get((b, w), 0))
        if status != vm.CST_DONE or (r0, r1) != (mbox[3 + j], mbox[6 + j]):
            print(f"job {j}: model status {status} result {r0:08x} {r1:08x}, "
                  f"design {mbox[3 + j]:08x} {mbox[6 + j]:08x}")
            errors += 1
        base += (r1 >> 6) & 0x3FF
        for b, w, v in writes:
            image[(b, w)] = v
        out_writes = [(w, v) for b, w, v in writes if w < STATE_OFF]
        for w, v in out_writes:
            if out[w] != v:
                print(f"job {j}: output word {w} is {out[w]:08x}, model {v:08x}")
                errors += 1
        print(f"job {j}: {steps} steps, {r0} bits in {len(out_writes)} words compared")
    for w in range(STATE_OFF, STATE_OFF + vm.STATE_WORDS):
        if out[w] != image.get((OUT_BANK, w), 0):
            print(f"state area word {w} is {out[w]:08x}, model {image.get((OUT_BANK, w), 0):08x}")
            errors += 1
    print("check_top: " + ("PASS" if errors == 0 else f"FAIL, {errors} differences"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
