#!/usr/bin/env python3
# =============================================================================
# gen_case.py : ak_vit unit test cases with expected results
# =============================================================================
"""Write one test case for tb_vit.sv: jobs, input preloads and the words each
job must leave in the banks, all from vit_model.py.

Usage: gen_case.py CASE OUTDIR --seed N
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import vit_model as vm  # noqa: E402

JOB_WORDS = 32
HEADER_WORDS = 8
NO_CHECK = 0xFF
G_STD = (0x5B, 0x79)
NUM_BANK = 16
BANK_WORDS = 1024


def desc_words(d):
    w0 = (d.base & 0x3FF) | (0 << 10) | ((d.count & 0x7FF) << 21)
    w1 = (d.lo & 0x3FF) | ((d.hi & 0x3FF) << 10) | ((d.bank & 0xF) << 20) | ((d.mode & 7) << 24) \
        | ((d.dir & 1) << 27)
    return w0, w1


class Case:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.image = {}
        self.jobs = []
        self.preload = []
        self.expect = []
        self.backpressure = 0
        self.watchdog = 200000
        self.bank_user = {}
        self.last_wait = -1
        self.stopped = None

    def read(self, bank, word):
        return self.image.get((bank, word), 0)

    def add_job(self, param, d0, d1, group, soft=None, op=1, desc_valid=3, kill=0, wait=1,
                delay=0, max_cycles=0, reset=0, expect=None, fast=0, raw=None, stop_area=None,
                check_area=0):
        """Append a job. expect: None for the model's answer, or a status to check
        without writes (the job's writes are then not modelled). stop_area: the
        (bank, offset) of the state area of a job that is killed or reset, kept
        as it was before the job and as the whole job would leave it.
        check_area: before it issues this job, the testbench checks that the
        last such area holds one of the two or has no marker."""
        index = len(self.jobs)
        # Firmware refills an input bank only after the job that read it has
        # completed, so a job waits when the bank's last reader may still run.
        if soft is not None:
            user = self.bank_user.get(d0.bank, -1)
            if user >= 0 and self.last_wait <= user:
                wait = 1
            self.bank_user[d0.bank] = index
        if wait:
            self.last_wait = index
        pre = (0, 0, 0, 0)
        if soft is not None:
            raw = (d0.bank, d0.base, vm.pack_soft(soft))
        if raw is not None:
            bank, base, words = raw
            pre = (len(self.preload) + 1, len(words), bank, base)
            self.preload.extend(words)
            for i, w in enumerate(words):
                self.image[(bank, base + i)] = w
        job = [0] * JOB_WORDS
        job[0] = op
        job[1:5] = param
        job[5] = desc_valid
        job[6], job[7] = desc_words(d0)
        job[8], job[9] = desc_words(d1)
        job[10] = group
        job[11] = index % 8
        job[12] = (index // 8) % 4
        job[13] = fast
        job[19] = kill
        job[20] = wait
        job[21] = delay
        job[22] = max_cycles
        job[23] = reset
        job[24:28] = pre
        if check_area:
            old, new = self.stopped
            job[28] = vm.STATE_WORDS
            job[29] = len(self.expect)
            self.expect.extend(old)
            job[30] = len(self.expect)
            self.expect.extend(new)
        if kill or reset:
            job[14] = NO_CHECK
            if stop_area is not None:
                bank, offset = stop_area
                area = range(offset, offset + vm.STATE_WORDS)
                old = {w: self.read(bank, w) for w in area}
                new = dict(old)
                _, _, _, writes = vm.decode_job(op, desc_valid, d0, d1, param, self.read)
                for b, w, v in writes:
                    if b == bank and w in new:
                        new[w] = v
                self.stopped = ([(bank * BANK_WORDS + w, old[w]) for w in area],
                                [(bank * BANK_WORDS + w, new[w]) for w in area])
        elif expect is not None:
            job[14] = expect
        else:
            status, r0, r1, writes = vm.decode_job(op, desc_valid, d0, d1, param, self.read)
            job[14], job[15], job[16] = status, r0, r1
            job[17] = len(writes)
            job[18] = len(self.expect)
            for bank, word, value in writes:
                self.image[(bank, word)] = value
                self.expect.append((bank * BANK_WORDS + word, value))
        self.jobs.append(job)
        return job

    def write(self, out):
        assert len(self.jobs) <= 256 and len(self.preload) <= 131072, "case too large for tb_vit"
        os.makedirs(out, exist_ok=True)
        header = [len(self.jobs), self.backpressure, self.watchdog, 0, 0, 0, 0, 0]
        with open(os.path.join(out, "case.hex"), "w") as f:
            for w in header:
                f.write(f"{w & 0xFFFFFFFF:08x}\n")
            for job in self.jobs:
                for w in job:
                    f.write(f"{w & 0xFFFFFFFF:08x}\n")
        with open(os.path.join(out, "preload.hex"), "w") as f:
            for w in self.preload or [0]:
                f.write(f"{w & 0xFFFFFFFF:08x}\n")
        with open(os.path.join(out, "expect.hex"), "w") as f:
            for a, v in self.expect or [(0, 0)]:
                f.write(f"{a:08x}\n{v & 0xFFFFFFFF:08x}\n")


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------

def block_soft(case, steps, pattern, gens=G_STD, noise=0.5, amp=12.0, tail=True):
    bits = list(case.rng.integers(0, 2, steps))
    if tail:
        bits[-6:] = [0] * 6
    coded = vm.puncture(vm.encode(bits, *gens), pattern)
    x = (1 - 2 * np.array(coded, dtype=float)) + case.rng.normal(0, noise, len(coded))
    return bits, vm.quantize(x * amp, 1.0)


def values_for(pattern, phase, steps):
    period, keep0, keep1 = pattern
    n = 0
    for t in range(steps):
        i = (phase + t) % period
        n += ((keep0 >> i) & 1) + ((keep1 >> i) & 1)
    return n


class Chain:
    """One code block cut into jobs, with its banks and state area."""

    def __init__(self, case, group, in_banks, out_bank, out_base, state_off, pattern, gens=G_STD,
                 trunc=0, equal=0, soft=None, steps=0):
        self.case, self.group = case, group
        self.in_banks, self.out_bank = in_banks, out_bank
        self.out_base, self.state_off = out_base, state_off
        self.base0 = out_base
        self.pattern, self.gens, self.trunc, self.equal = pattern, gens, trunc, equal
        self.soft, self.steps = soft, steps
        self.pos, self.vpos, self.count = 0, 0, 0
        self.in_base = 0

    def job(self, length, last=False, out_words=200, fast=None, **kw):
        first = self.count == 0
        n = values_for(self.pattern, self.pos % self.pattern[0], length)
        vals = self.soft[self.vpos:self.vpos + n]
        bank = self.in_banks[self.count % len(self.in_banks)]
        d0 = vm.Desc(bank, self.in_base, max(1, (len(vals) + 3) // 4))
        d1 = vm.Desc(self.out_bank, self.out_base, out_words, dir_write=1)
        param = vm.make_param(self.gens[0], self.gens[1], int(first), int(last), int(not first),
                              self.trunc, self.equal, length, self.state_off, self.pattern)
        if fast is None:
            fast = int(kw.get("wait", 1) == 1 and self.case.rng.random() < 0.3)
        job = self.case.add_job(param, d0, d1, self.group, soft=vals, fast=fast, **kw)
        # The next job continues where this one stopped, whole words on
        if job[14] == 0:
            self.out_base += (job[16] >> 6) & 0x3FF
        self.pos += length
        self.vpos += n
        self.count += 1
        return job


def random_pattern(rng):
    if rng.random() < 0.8:
        return list(vm.PATTERNS.values())[rng.integers(0, 4)]
    period = int(rng.integers(1, 9))
    keep0 = int(rng.integers(0, 256)) | 1
    keep1 = int(rng.integers(0, 256))
    return (period, keep0, keep1)


def random_gens(rng):
    if rng.random() < 0.5:
        return G_STD
    return (int(rng.integers(1, 128)), int(rng.integers(1, 128)))


def random_cut(rng, total, parts):
    if parts == 1:
        return [total]
    cuts = sorted(rng.choice(np.arange(1, total), parts - 1, replace=False))
    return [int(b - a) for a, b in zip([0] + cuts, cuts + [total])]


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def case_basic(case):
    """Whole blocks in one job, every pattern, both start and end modes."""
    for i, pattern in enumerate(vm.PATTERNS.values()):
        for trunc in (0, 1):
            steps = int(case.rng.integers(20, 400))
            _, soft = block_soft(case, steps, pattern, noise=0.6)
            chain = Chain(case, 1, [i % 2], 2 + i % 2, 64 * trunc, 780, pattern, trunc=trunc,
                          equal=int(case.rng.integers(0, 2)), soft=soft)
            chain.job(steps, last=True)


def case_chain(case):
    """Chained blocks cut at random, interleaved with another stream's jobs."""
    rng = case.rng
    pa, pb = random_pattern(rng), random_pattern(rng)
    na, nb = int(rng.integers(200, 700)), int(rng.integers(100, 500))
    _, soft_a = block_soft(case, na, pa, noise=0.7)
    _, soft_b = block_soft(case, nb, pb, noise=0.7)
    a = Chain(case, 3, [0, 1], 2, 0, 780, pa, trunc=int(rng.integers(0, 2)), soft=soft_a)
    b = Chain(case, 7, [4, 5], 6, 100, 500, pb, gens=random_gens(rng),
              trunc=int(rng.integers(0, 2)), soft=soft_b)
    cuts_a = random_cut(rng, na, int(rng.integers(2, 6)))
    cuts_b = random_cut(rng, nb, int(rng.integers(1, 4)))
    order = ["a"] * len(cuts_a) + ["b"] * len(cuts_b)
    rng.shuffle(order)
    ia = ib = 0
    for name in order:
        if name == "a":
            a.job(cuts_a[ia], last=ia == len(cuts_a) - 1, wait=int(rng.integers(0, 2)))
            ia += 1
        else:
            b.job(cuts_b[ib], last=ib == len(cuts_b) - 1, wait=int(rng.integers(0, 2)))
            ib += 1
    # The same blocks in one job each must give the same bits
    check_chain_equal(case, soft_a, pa, a, cuts_a)


def check_chain_equal(case, soft, pattern, chain, cuts):
    image = {}
    words = vm.pack_soft(soft)
    for i, w in enumerate(words):
        image[(0, i)] = w
    total = sum(cuts)
    param = vm.make_param(chain.gens[0], chain.gens[1], 1, 1, 0, chain.trunc, chain.equal, total,
                          0, pattern)
    status, r0, _, writes = vm.decode_job(1, 3, vm.Desc(0, 0, len(words) % 1024),
                                          vm.Desc(1, 0, 1000), param,
                                          lambda b, w: image.get((b, w), 0))
    assert status == 0
    single = {w: v for _, w, v in writes}
    # The chain's output words lie contiguously from its first base, as the
    # single job's do from word 0
    out = {}
    area = range(chain.state_off, chain.state_off + vm.STATE_WORDS)
    for job in case.jobs:
        if job[10] == chain.group and job[14] == 0:
            for a, v in case.expect[job[18]:job[18] + job[17]]:
                if a // BANK_WORDS == chain.out_bank and a % BANK_WORDS not in area:
                    out[a % BANK_WORDS] = v
    nwords = (total + 31) // 32
    chain_words = [out.get(chain.base0 + i) for i in range(nwords)]
    assert chain_words == [single[i] for i in range(nwords)], \
        "chained decode differs from the single job"


def case_wrap(case):
    """All-maximum soft inputs: every metric wraps many times."""
    for value in (31, -32):
        pattern = vm.PATTERNS["1/2"]
        steps = 1200
        soft = [value] * (2 * steps)
        chain = Chain(case, 2, [0, 1], 2, 0, 780, pattern, soft=soft, trunc=1)
        chain.job(500)
        chain.job(700, last=True)
        chain = Chain(case, 2, [4], 6, 0, 780, pattern, soft=soft, trunc=0, equal=1)
        chain.job(steps, last=True)


def case_errors(case):
    """Each refused configuration, followed at once by a good job of another group."""
    rng = case.rng
    pattern = vm.PATTERNS["3/4"]
    _, soft = block_soft(case, 400, pattern)
    good = Chain(case, 9, [4, 5], 6, 0, 780, pattern, soft=soft)
    good_cuts = [20] * 18
    g = 0

    def good_job():
        nonlocal g
        good.job(good_cuts[g], last=g == len(good_cuts) - 1, wait=0)
        g += 1

    def bad(param, d0=None, d1=None, op=1, desc_valid=3, soft_vals=None):
        d0 = d0 or vm.Desc(0, 0, 8)
        d1 = d1 or vm.Desc(2, 0, 64, dir_write=1)
        case.add_job(param, d0, d1, 4, soft=soft_vals, op=op, desc_valid=desc_valid, wait=0)
        good_job()

    base = dict(g0=0x5B, g1=0x79, first=1, last=1, cont=0, trunc=0, equal=0, length=20,
                state_off=780, pattern=pattern)

    def p(**kw):
        args = dict(base)
        args.update(kw)
        return vm.make_param(**args)

    bad(p(g0=0))
    bad(p(g1=0))
    bad(p(pattern=(3, 0x08, 0x30)))
    bad(p(length=0))
    bad(p(first=0, cont=0, last=0))
    bad(p(first=1, cont=1))
    bad(p(first=0, cont=1), d1=vm.Desc(2, 0, 64, dir_write=1))
    bad(p(last=0, state_off=950))
    bad(p(last=0, state_off=40))
    bad(p(length=400), d1=vm.Desc(2, 0, 12, dir_write=1))
    bad(p(), op=2)
    bad(p(), desc_valid=1)
    # A state area whose undecoded start is not on a byte of the output word
    area = [0] * vm.STATE_WORDS
    area[0] = 13 | (vm.MARKER << 16)
    area[1] = 100
    case.add_job(p(first=0, cont=1), vm.Desc(0, 0, 8), vm.Desc(2, 0, 64, dir_write=1), 4,
                 raw=(2, 780, area), wait=0)
    good_job()
    # A first job too short to save its state
    bad(p(last=0, length=5))
    # A header whose U is not the one a save writes for its step count
    area = [0] * vm.STATE_WORDS
    area[0] = vm.MARKER << 16
    area[1] = 200
    case.add_job(p(first=0, cont=1), vm.Desc(0, 0, 8), vm.Desc(2, 0, 64, dir_write=1), 4,
                 raw=(2, 780, area), wait=0)
    good_job()
    # A valid header over path metrics that spread by 769
    area = [0] * vm.STATE_WORDS
    area[0] = 20 | (vm.MARKER << 16)
    area[1] = 20
    area[20] = 769 << 12
    case.add_job(p(first=0, cont=1), vm.Desc(0, 0, 8), vm.Desc(2, 0, 64, dir_write=1), 4,
                 raw=(2, 780, area), wait=0)
    good_job()
    # Input that runs out: two words for 20 steps at rate 3/4
    case.add_job(p(length=40), vm.Desc(0, 0, 2), vm.Desc(2, 0, 64, dir_write=1), 4,
                 soft=soft[:8], wait=0, expect=vm.CST_ERROR)
    good_job()
    # Output window that leaves the descriptor's range: bounds fault
    case.add_job(p(length=200), vm.Desc(0, 0, 67), vm.Desc(2, 1020, 8, hi=1023, dir_write=1), 4,
                 soft=soft[:268], wait=1, expect=vm.CST_BOUNDS)
    while g < len(good_cuts):
        good_job()
    del rng


def case_kill(case):
    """Kill a running chain job, with a job of another group queued behind it."""
    rng = case.rng
    pattern = vm.PATTERNS["1/2"]
    _, soft_a = block_soft(case, 1200, pattern)
    _, soft_b = block_soft(case, 700, pattern)
    a = Chain(case, 5, [0, 1], 2, 0, 780, pattern, soft=soft_a)
    b = Chain(case, 6, [4, 5], 6, 0, 780, pattern, soft=soft_b)
    a.job(300)
    b.job(150, wait=0)
    for point in rng.integers(4, 250, 3):
        a.job(300, wait=1, kill=int(point))
        b.job(50, wait=0)
    # A killed queued job
    victim = Chain(case, 5, [8], 9, 0, 780, pattern, soft=soft_a)
    b.job(100, wait=1)
    victim.job(200, wait=0, kill=2)
    b.job(50, wait=0)
    # Kills in the restore and in the save of a continue job, each with a job
    # of another group queued behind it
    for n, delay in enumerate(rng.integers(6, 24, 2).tolist() + rng.integers(160, 220, 2).tolist()):
        chain = Chain(case, 5, [10 + n % 2], 12 + n % 2, 0, 780, pattern, soft=soft_a)
        chain.job(60, wait=1)
        chain.job(100, wait=1, kill=int(delay))
        b.job(20, wait=0)
    b.job(30, last=True, wait=1)


def case_throughput(case):
    """A 900-step continue job at rate 3/4 with restore and save."""
    pattern = vm.PATTERNS["3/4"]
    _, soft = block_soft(case, 2000, pattern)
    chain = Chain(case, 1, [0, 1], 2, 0, 780, pattern, soft=soft)
    chain.job(100)
    chain.job(900, max_cycles=1200)
    chain.job(900, max_cycles=1200, last=True)


def case_reset(case):
    """Reset in mid-job, then a job in the first cycle after reset."""
    pattern = vm.PATTERNS["2/3"]
    _, soft = block_soft(case, 600, pattern)
    first = Chain(case, 1, [0], 2, 0, 780, pattern, soft=soft)
    first.job(400, last=True, reset=int(case.rng.integers(5, 300)))
    again = Chain(case, 2, [1], 3, 0, 780, pattern, soft=soft)
    again.job(400, last=True, wait=1)
    # Reset in the restore and in the save of a continue job
    for n, delay in enumerate((int(case.rng.integers(8, 20)), int(case.rng.integers(160, 220)))):
        chain = Chain(case, 3, [4 + n], 6 + n, 0, 780, pattern, soft=soft)
        chain.job(60, fast=0)
        chain.job(100, reset=delay, fast=0)
        after = Chain(case, 4, [8 + n], 10 + n, 0, 780, pattern, soft=soft)
        after.job(150, last=True, wait=1)


def case_random(case):
    """Random chains, patterns, generators, modes and kills."""
    rng = case.rng
    case.backpressure = int(rng.integers(0, 40))
    chains = []
    for c in range(3):
        pattern = random_pattern(rng)
        gens = random_gens(rng)
        steps = int(rng.integers(50, 900))
        _, soft = block_soft(case, steps, pattern, gens=gens, noise=float(rng.uniform(0.2, 0.9)))
        chain = Chain(case, 10 + c, [4 * c, 4 * c + 1], 4 * c + 2, 0, 780, pattern, gens=gens,
                      trunc=int(rng.integers(0, 2)), equal=int(rng.integers(0, 2)), soft=soft)
        chains.append((chain, random_cut(rng, steps, int(rng.integers(1, 5)))))
    order = []
    for c, (_, cuts) in enumerate(chains):
        order += [c] * len(cuts)
    rng.shuffle(order)
    done = [0, 0, 0]
    for c in order:
        chain, cuts = chains[c]
        chain.job(cuts[done[c]], last=done[c] == len(cuts) - 1, wait=int(rng.integers(0, 2)))
        done[c] += 1


def case_false_detect(case):
    """A false detect's packet group is aborted while the narrowband chain holds
    the decoder: its queued job, and then its running job, are killed, and the
    narrowband jobs complete with their own output and within their time."""
    rng = case.rng
    nb_pattern = vm.PATTERNS["1/2"]
    _, nb_soft = block_soft(case, 1600, nb_pattern, noise=0.7)
    nb = Chain(case, 2, [0, 1], 2, 0, 780, nb_pattern, soft=nb_soft)
    ofdm_pattern = vm.PATTERNS["3/4"]
    _, noise_soft = block_soft(case, 3000, ofdm_pattern, noise=3.0)
    nb.job(200)
    for n in range(2):
        # Narrowband running, packet job queued behind it and killed there
        nb.job(300, wait=1, max_cycles=300 + 160)
        packet = Chain(case, 9, [8 + n], 9 + n, 0, 780, ofdm_pattern, soft=noise_soft)
        packet.job(1500, wait=0, kill=int(rng.integers(20, 200)))
        # Packet job running, narrowband queued behind it
        packet = Chain(case, 9, [12 + n], 13 + n, 0, 780, ofdm_pattern, soft=noise_soft)
        packet.job(1500, wait=1, kill=int(rng.integers(40, 400)))
        nb.job(200 if n == 0 else 500, last=n == 1, wait=0, max_cycles=500 + 160)


def case_short(case):
    """Chains whose first and continue jobs write no output word."""
    pattern = vm.PATTERNS["1/2"]
    _, soft = block_soft(case, 400, pattern)
    chain = Chain(case, 3, [0, 1], 2, 0, 780, pattern, soft=soft, trunc=1, equal=1)
    chain.job(8, out_words=7)
    chain.job(8, out_words=7)
    chain.job(42, out_words=7)
    chain.job(60, last=True, out_words=7)
    chain = Chain(case, 4, [4, 5], 6, 0, 780, pattern, soft=soft, trunc=1, equal=1)
    chain.job(58, out_words=7)
    chain.job(10, out_words=7)
    chain.job(100, last=True, out_words=7)
    # The top-level job table's windows, started fast and from the queue
    for n, fast in enumerate((1, 0)):
        chain = Chain(case, 6, [12 + n], 3, 15 + 100 * n, 788, pattern, soft=soft, trunc=1, equal=1)
        chain.in_base = 102
        chain.job(8, out_words=7, fast=fast)
        chain.job(50, last=True, out_words=7, fast=fast)
    chain = Chain(case, 5, [8, 9], 10, 0, 780, vm.PATTERNS["3/4"], soft=soft, trunc=0)
    chain.job(6)
    chain.job(30)
    chain.job(70, last=True)


def case_save_stop(case):
    """A chain whose every save is checked, then saves stopped by a kill or a
    reset at points across the save. Each stopped chain is restarted from its
    first job, which checks the area left behind before it is issued."""
    rng = case.rng
    pattern = vm.PATTERNS["1/2"]
    _, soft = block_soft(case, 1200, pattern)
    chain = Chain(case, 3, [0, 1], 2, 0, 780, pattern, soft=soft, trunc=1)
    for length in (150, 230, 104, 300):
        chain.job(length, wait=1)
    chain.job(200, last=True, wait=1)

    # Victims: a continue job, or a first job that is not last
    kills = list(range(110, 270, 5)) + [int(v) for v in rng.integers(110, 270, 4)]
    resets = list(range(155, 265, 15))
    stops = [("kill", v) for v in kills] + [("reset", v) for v in resets]
    for n, (how, delay) in enumerate(stops):
        bank = 4 + n % 4
        out_bank = 8 + n % 4
        chain = Chain(case, 5, [bank], out_bank, 0, 780, pattern, soft=soft)
        stop = {how: delay, "stop_area": (out_bank, 780), "fast": 0}
        if n % 5 == 4:
            chain.job(160, wait=1, **stop)
        else:
            chain.job(60, wait=1)
            chain.job(100, wait=1, **stop)
        again = Chain(case, 5, [bank], out_bank, 0, 780, pattern, soft=soft)
        # The delay keeps the restart clear of a kill that comes after the
        # victim has completed
        again.job(60, wait=1, delay=120, check_area=1)
        again.job(80, last=True, wait=1)


def case_backpressure(case):
    case_chain(case)
    case.backpressure = 45


CASES = {
    "basic": case_basic,
    "chain": case_chain,
    "short": case_short,
    "wrap": case_wrap,
    "errors": case_errors,
    "kill": case_kill,
    "throughput": case_throughput,
    "reset": case_reset,
    "random": case_random,
    "backpressure": case_backpressure,
    "false_detect": case_false_detect,
    "save_stop": case_save_stop,
}


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("case", choices=sorted(CASES))
    ap.add_argument("out")
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    case = Case(args.seed)
    CASES[args.case](case)
    case.write(args.out)
    print(f"{args.case}: {len(case.jobs)} jobs, {len(case.expect)} checked words")


if __name__ == "__main__":
    main()
