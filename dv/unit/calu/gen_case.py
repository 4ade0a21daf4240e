#!/usr/bin/env python3
# =============================================================================
# gen_case.py : ak_calu testbench stimulus and expected values
# =============================================================================

import argparse
import json
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import calu_model as model  # noqa: E402

OPS = {
    "add": model.OP_ADD,
    "sub": model.OP_SUB,
    "copy": model.OP_COPY,
    "mag2": model.OP_MAG2,
    "max": model.OP_MAX,
    "rot": model.OP_ROT,
    "cordic": model.OP_CORDIC,
    "demap": model.OP_DEMAP,
}

HEADER_WORDS = 8
JOB_WORDS = 32
NO_CPL = 0xFF
DIR_READ = 0
DIR_WRITE = 1

# =============================================================================
# Stimulus data
# =============================================================================


def signal(rng, n, kind):
    if kind == "max":
        return rng.choice([-32768, 32767], size=(n, 2)).astype(np.int64)
    if kind == "small":
        return rng.integers(-32768, 32768, size=(n, 2)) >> rng.integers(4, 14)
    if kind == "mixed":
        v = rng.integers(-32768, 32768, size=(n, 2))
        return v >> rng.integers(0, 12, size=(n, 1))
    if kind == "ties":
        return rng.integers(-3, 4, size=(n, 2)) * 9000
    return rng.integers(-32768, 32768, size=(n, 2)).astype(np.int64)


def symbols(rng, n, mod, spacing):
    """Noisy constellation points at the odd multiples of the spacing."""
    m = model.BITS_PER_AXIS[mod]
    levels = rng.integers(0, 2**m, size=(n, 2)) * 2 - (2**m - 1)
    noise = rng.normal(scale=0.6 * spacing, size=(n, 2))
    v = np.round(levels * spacing + noise)
    if mod == 0:
        v[:, 1] = rng.integers(-spacing, spacing + 1, size=n)
    return np.clip(v, -32768, 32767).astype(np.int64)


def desc_words(bank, base, count, direction=DIR_READ):
    w0 = (base & 0x3FF) | ((count & 0x7FF) << 21)
    w1 = (1023 << 10) | ((bank & 0xF) << 20) | ((direction & 1) << 27)
    return w0, w1


def pack(word):
    return (int(word[0]) & 0xFFFF) | ((int(word[1]) & 0xFFFF) << 16)


def unpack_into(bank_words, values):
    for i, w in enumerate(values):
        re, im = model.split(w)
        bank_words[i] = (re, im)


# =============================================================================
# Random job mix
# =============================================================================


def random_job(rng):
    op = str(rng.choice(list(OPS)))
    banks = [int(b) for b in rng.permutation(16)[:3]]
    count = int(rng.integers(1, 260))
    job = dict(op=op, count=count, group=int(rng.integers(1, 4)), gap=int(rng.integers(0, 20)),
               deadline=int(rng.integers(0, 5000)), armed=int(rng.integers(0, 2)),
               fast=int(rng.random() < 0.1), wait_cpl=int(rng.random() < 0.2),
               data=str(rng.choice(["normal", "mixed", "max", "small"])))
    job["a"] = [banks[0], int(rng.integers(0, 1024 - count))]
    job["b"] = [banks[1], int(rng.integers(0, 1024 - count))]
    if op == "mag2":
        job["shift"] = int(rng.integers(0, 32))
    elif op == "max":
        job["key_real"] = int(rng.integers(0, 2))
        job["data"] = str(rng.choice(["normal", "ties", "max"]))
    elif op == "rot":
        job["freq"] = int(rng.integers(0, 2**32))
        job["phase"] = int(rng.integers(0, 2**32))
    elif op == "demap":
        mod = int(rng.integers(0, 5))
        m = model.BITS_PER_AXIS[mod]
        spacing = int(rng.integers(16, 32768 >> m))
        scale = int(rng.integers(1, 65536))
        job.update(mod=mod, weight=int(rng.integers(0, 2)), spacing=spacing, scale=scale)
        typical = spacing * scale / 8.0
        job["shift"] = int(np.clip(round(math.log2(max(typical, 1))) + rng.integers(-3, 4), 0, 31))
        job["data"] = "symbols" if rng.random() < 0.8 else str(job["data"])
    words = 4
    if op == "demap":
        words = model.BITS_PER_SYMBOL[job["mod"]]
    dcount = (count * words + 3) // 4
    job["d"] = [banks[2], int(rng.integers(0, 1024 - dcount))]
    return job


def bad_job(rng, kind):
    job = random_job(rng)
    job["bad"] = kind
    return job


# =============================================================================
# Case build
# =============================================================================


def job_setup(job):
    """Op code, parameters and descriptors of one job."""
    name = job["op"]
    op = OPS[name]
    count = job["count"]
    param = [0, 0, 0]
    param[0] = (job.get("shift", 0) & 0x1F) << 8
    if name == "max":
        param[0] |= job.get("key_real", 0)
    if name == "rot":
        param[1] = job.get("freq", 0) & 0xFFFFFFFF
        param[2] = job.get("phase", 0) & 0xFFFFFFFF
    if name == "demap":
        param[0] |= job["mod"] | (job.get("weight", 0) << 3)
        param[1] = (job["spacing"] & 0xFFFF) | ((job["scale"] & 0xFFFF) << 16)
    uses_b = name in ("add", "sub") or (name == "demap" and job.get("weight", 0))
    uses_d = name != "max"
    d_count = count
    if name == "demap":
        d_count = (count * model.BITS_PER_SYMBOL[job["mod"]] + 3) // 4
    job.setdefault("b", [(job["a"][0] + 1) % 16, 0])
    job.setdefault("d", [(job["a"][0] + 2) % 16, 0])
    descs = {0: desc_words(job["a"][0], job["a"][1], count)}
    if uses_b:
        descs[1] = desc_words(job["b"][0], job["b"][1], count)
    if uses_d:
        descs[2] = desc_words(job["d"][0], job["d"][1], d_count, DIR_WRITE)

    bad = job.get("bad")
    if bad == "op":
        op = int(job.get("bad_op", 0x09))
    elif bad == "desc":
        if 1 in descs:
            del descs[1]
        else:
            descs[1] = desc_words(job["b"][0], job["b"][1], count)
    elif bad == "dir":
        w0, w1 = descs[0]
        descs[0] = (w0, w1 | (1 << 27))
    elif bad == "count":
        if 2 in descs:
            w0, w1 = descs[2]
            descs[2] = ((w0 & ~(0x7FF << 21)) | (((d_count + 1) & 0x7FF) << 21), w1)
        else:
            descs[1] = desc_words(job["b"][0], job["b"][1], count + 1)
    elif bad == "mod":
        param[0] = (param[0] & ~7) | int(job.get("bad_mod", 5))
        op = model.OP_DEMAP
        if 2 not in descs:
            descs[2] = desc_words(job["d"][0], job["d"][1], count, DIR_WRITE)
    return op, param, descs


def build(case, seed):
    rng = np.random.default_rng(seed)
    banks = rng.integers(-32768, 32768, size=(16, 1024, 2)).astype(np.int64)
    jobs = list(case.get("jobs", []))
    if "random" in case:
        spec = case["random"]
        for _ in range(spec["jobs"]):
            if rng.random() < spec.get("bad_rate", 0.0):
                jobs.append(bad_job(rng, str(rng.choice(["op", "desc", "dir", "count", "mod"]))))
            else:
                jobs.append(random_job(rng))
        case = dict(case)
        case["backpressure"] = int(rng.integers(0, 45))
        case["write_latency"] = int(rng.integers(1, 9))
    compare = 0xFFFF
    words = []

    # Inputs of every job before any runs, in issue order
    for job in jobs:
        count = job["count"]
        kind = job.get("data", "normal")
        bank, base = job["a"]
        if kind == "symbols":
            banks[bank, base:base + count] = symbols(rng, count, job["mod"], job["spacing"])
        else:
            banks[bank, base:base + count] = signal(rng, count, kind)
        if "b" not in job:
            continue
        bank, base = job["b"]
        if job["op"] == "demap":
            weights = rng.integers(0, 65536, size=count)
            banks[bank, base:base + count, 0] = np.where(weights > 32767, weights - 65536, weights)
        else:
            banks[bank, base:base + count] = signal(rng, count, str(job.get("data_b", kind)))
    init = banks.copy()

    results = {}
    for index, job in enumerate(jobs):
        if "phase_from" in job:
            job = dict(job, phase=results[job["phase_from"]][0])
        op, param, descs = job_setup(job)
        mask = sum(1 << s for s in descs)
        kill = job.get("kill", 0)
        queued_kill = job.get("queued_kill", 0)
        fault = job.get("fault", None)
        if kill or queued_kill or fault or job.get("lost", 0):
            status = model.CST_BOUNDS if fault else (model.CST_ABORTED if kill else NO_CPL)
            r0, r1 = 0, 0
            for s in descs:
                compare &= ~(1 << ((descs[s][1] >> 20) & 0xF))
        else:
            fields = {s: model.desc_fields(*descs[s]) for s in descs}
            if not model.config_ok(op, mask, fields, param):
                status, r0, r1 = model.CST_ERROR, 0, 0
            else:
                a = fields[0]
                n = model.full(a["count"])
                a_words = [pack(w) for w in banks[a["bank"], a["base"]:a["base"] + n]]
                b_words = []
                if 1 in fields:
                    b = fields[1]
                    b_words = [pack(w) for w in banks[b["bank"], b["base"]:b["base"] + n]]
                status, r0, r1, out = model.run_job(a_words, b_words, op, param)
                if 2 in fields:
                    d = fields[2]
                    unpack_into(banks[d["bank"], d["base"]:d["base"] + len(out)], out)

        results[index] = (r0, r1)
        w = [0] * JOB_WORDS
        w[0] = op
        w[1] = param[0]
        w[2] = mask
        for slot, d in descs.items():
            w[3 + 2 * slot] = d[0]
            w[4 + 2 * slot] = d[1]
        w[9] = job.get("group", 1)
        w[10] = job.get("ctx", index % 8)
        w[11] = job.get("slot", index % 4)
        w[12] = job.get("deadline", 0) & 0xFFFFFFFF
        w[13] = job.get("armed", 0)
        w[14] = job.get("fast", 0)
        w[15] = status
        w[16] = r0 & 0xFFFFFFFF
        w[17] = r1 & 0xFFFFFFFF
        w[18] = kill
        w[19] = job.get("gap", 0)
        w[20] = job.get("wait_cpl", 0)
        w[21] = index & 0xF
        w[22] = job.get("rank", 0)
        w[23] = job.get("max_cycles", 0)
        if fault:
            w[27] = fault[0] + 1
            w[28] = fault[1]
        w[29] = job.get("after_reset", 0)
        w[30] = param[1]
        w[31] = param[2]
        words += w

    # Jobs that must write what an earlier job wrote, word for word
    for job in jobs:
        if "same_as" in job:
            ref = jobs[job["same_as"]]
            d_bank, d_base = job["d"]
            r_bank, r_base = ref["d"]
            if "same_span" in job:
                r_base += job["same_span"][0]
            if not np.array_equal(banks[d_bank, d_base:d_base + job["count"]],
                                  banks[r_bank, r_base:r_base + job["count"]]):
                raise SystemExit(f"gen_case: {job['op']} output differs from job {job['same_as']}")

    header = [0] * HEADER_WORDS
    header[0] = len(jobs)
    header[1] = case.get("backpressure", 0)
    header[2] = case.get("write_latency", 3)
    header[3] = case.get("watchdog", 200000)
    header[4] = compare & 0xFFFF
    header[5] = seed & 0x7FFFFFFF
    header[7] = case.get("reset_at", 0)
    return header + words, init, banks


def write_hex(path, values):
    with open(path, "w") as f:
        for v in values:
            f.write("%08x\n" % (int(v) & 0xFFFFFFFF))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    with open(args.case) as f:
        case = json.load(f)
    os.makedirs(args.out, exist_ok=True)
    words, init, expect = build(case, args.seed)
    write_hex(os.path.join(args.out, "case.hex"), words)
    write_hex(os.path.join(args.out, "bank_init.hex"), [pack(w) for w in init.reshape(-1, 2)])
    write_hex(os.path.join(args.out, "bank_expect.hex"), [pack(w) for w in expect.reshape(-1, 2)])


if __name__ == "__main__":
    main()
