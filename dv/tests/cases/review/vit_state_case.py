#!/usr/bin/env python3
# =============================================================================
# vit_state_case.py : Viterbi continue jobs on altered state areas
# =============================================================================
"""Write one tb_vit case in which a continue job restores a state area that
was changed after the save, and the expectation that the state area section
of ak_vit.rst gives for it.

Usage: vit_state_case.py CASE OUTDIR --seed N
"""

import argparse
import os
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "unit", "vit"))
import gen_case as gc  # noqa: E402
import vit_model as vm  # noqa: E402

OUT_BANK = 2
STATE_OFF = 780
RATE_HALF = vm.PATTERNS[list(vm.PATTERNS)[0]]


def alter_area(case, group, words):
    """Overwrite state area words between two jobs of a chain with a refused
    job of another group whose preload carries the new words. The image the
    model sees keeps the saved words."""
    saved = {w: case.read(OUT_BANK, STATE_OFF + w) for w in words}
    first = min(words)
    last = max(words)
    raw = [words.get(w, saved.get(w, case.read(OUT_BANK, STATE_OFF + w)))
           for w in range(first, last + 1)]
    d0 = vm.Desc(8, 0, 1)
    d1 = vm.Desc(9, 0, 1, dir_write=1)
    case.add_job([0, 0, 0, 0], d0, d1, group, op=0, wait=1, expect=vm.CST_ERROR,
                 raw=(OUT_BANK, STATE_OFF + first, raw))
    return saved


def restore_image(case, saved):
    for w, v in saved.items():
        case.image[(OUT_BANK, STATE_OFF + w)] = v


def case_carry_high(case):
    """Bits of the carried word at and above c are ignored (section 6), so a
    continue job on an area whose carried word has them set must write what
    it writes on the saved area."""
    steps = 400
    _, soft = gc.block_soft(case, steps, RATE_HALF, noise=0.5)
    chain = gc.Chain(case, 3, [0, 1], OUT_BANK, 0, STATE_OFF, RATE_HALF, soft=soft)
    first = chain.job(200, wait=1, fast=0)
    carried = case.read(OUT_BANK, STATE_OFF + 2)
    head = case.read(OUT_BANK, STATE_OFF)
    tau = case.read(OUT_BANK, STATE_OFF + 1)
    c = (tau - (head & 0x7F)) % 32
    assert first[14] == 0 and c == 16, (first[14], c)
    mask = (1 << c) - 1
    alter_area(case, 5, {2: (carried & mask) | (0xFFFFFFFF & ~mask)})
    # The expectation is taken on the saved area, because section 6 ignores
    # the bits that were changed
    case.image[(OUT_BANK, STATE_OFF + 2)] = carried
    chain.job(150, wait=1, fast=0)
    chain.job(steps - 350, last=True, wait=1, fast=0)


def case_short_window(case):
    """A header with U below 88 and tau_start - U a multiple of 16 would pass
    the other restore checks of section 3.4. A continue job that is not last
    and has L = 1 then has u_end = 16 floor((tau_end - 88) / 16) below u_start, so Nout
    of section 4.3 is negative. The job must end in bounded time and write
    nothing outside its output window; the document does not say whether it
    is refused. The runner accepts CST_ERROR, or CST_DONE with Nout and A
    zero."""
    steps = 400
    _, soft = gc.block_soft(case, steps, RATE_HALF, noise=0.5)
    chain = gc.Chain(case, 3, [0, 1], OUT_BANK, 0, STATE_OFF, RATE_HALF, soft=soft)
    chain.job(200, wait=1, fast=0)
    head = case.read(OUT_BANK, STATE_OFF)
    tau = case.read(OUT_BANK, STATE_OFF + 1)
    assert tau == 200
    # U = 0 with tau_start = 200
    alter_area(case, 5, {0: head & ~0x7F})
    # Output window of one word, so any write past it is a bounds fault
    n = gc.values_for(RATE_HALF, 0, 1)
    vals = soft[chain.vpos:chain.vpos + n]
    d0 = vm.Desc(0, 0, max(1, (len(vals) + 3) // 4))
    d1 = vm.Desc(OUT_BANK, chain.out_base, 1, dir_write=1)
    param = vm.make_param(gc.G_STD[0], gc.G_STD[1], 0, 0, 1, 0, 0, 1, STATE_OFF, RATE_HALF)
    job = case.add_job(param, d0, d1, 3, soft=vals, wait=1, expect=vm.CST_ERROR)
    # Either outcome is checked by the runner from the completion line
    job[14] = gc.NO_CHECK


def case_metrics_random(case):
    """The restore checks of section 3.4 look only at the header, so a
    continue job restores path metrics of any value. Beats 5 to 10 are
    overwritten with random words; the job must complete, and the runner
    fails on any assertion of the unit. The decoded bits are not checked."""
    steps = 300
    _, soft = gc.block_soft(case, steps, RATE_HALF, noise=0.5)
    chain = gc.Chain(case, 3, [0, 1], OUT_BANK, 0, STATE_OFF, RATE_HALF, soft=soft)
    chain.job(100, wait=1, fast=0)
    words = {w: int(case.rng.integers(0, 1 << 32)) for w in range(20, 44)}
    alter_area(case, 5, words)
    job = chain.job(100, last=True, wait=1, fast=0)
    job[14] = gc.NO_CHECK


def case_kill_save(case):
    """A continue job is killed in its save, and the same continue job is
    issued again as the last job of the chain. The header beat of the killed
    save passes the checks of section 3.4, so the job restores a mixed area.
    The job must complete, and the runner fails on any assertion of the
    unit. The decoded bits are not checked, because the document does not
    say what a killed save leaves."""
    steps = 400
    _, soft = gc.block_soft(case, steps, RATE_HALF, noise=0.5)
    for delay in range(160, 220, 6):
        chain = gc.Chain(case, 3, [0, 1], OUT_BANK, 0, STATE_OFF, RATE_HALF, soft=soft)
        chain.job(60, wait=1, fast=0)
        mark = (chain.pos, chain.vpos, chain.count, chain.out_base)
        chain.job(100, wait=1, fast=0, kill=delay)
        chain.pos, chain.vpos, chain.count, chain.out_base = mark
        job = chain.job(100, last=True, wait=1, fast=0, delay=20)
        job[14] = gc.NO_CHECK


CASES = {
    "metrics_random": case_metrics_random,
    "kill_save": case_kill_save,
    "carry_high": case_carry_high,
    "short_window": case_short_window,
}


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("case", choices=sorted(CASES))
    ap.add_argument("out")
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    case = gc.Case(args.seed)
    case.watchdog = 100000
    CASES[args.case](case)
    case.write(args.out)
    print(f"{args.case}: {len(case.jobs)} jobs, {len(case.expect)} checked words")


if __name__ == "__main__":
    main()
