#!/usr/bin/env python3
# =============================================================================
# gen_case.py : ak_cmac testbench stimulus and expected values
# =============================================================================

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import cmac_model as model  # noqa: E402

OPS = {
    "fft": model.OP_FFT,
    "dot": model.OP_DOT,
    "corr": model.OP_CORR,
    "vmul": model.OP_VMUL,
    "vsum": model.OP_VMUL,
    "matvec": model.OP_MATVEC,
    "bad": 0x7F,
}

HEADER_WORDS = 8
JOB_WORDS = 32
NO_CPL = 0xFF

AM_LINEAR = 0
AM_BITREV = 4
AM_DIGITREV = 5
AM_FFT = 6
MODES = {"linear": AM_LINEAR, "bitrev": AM_BITREV, "digitrev": AM_DIGITREV}
DIR_READ = 0
DIR_WRITE = 1

# =============================================================================
# Stimulus data
# =============================================================================


def signal(rng, n, level_db, kind):
    """Complex test vector with its largest component at level_db below full scale."""
    if kind == "max":
        v = rng.choice([-32768, 32767], size=(n, 2))
        return v.astype(np.int64)
    if kind == "ofdm":
        sym = rng.choice([-1, 1], n) + 1j * rng.choice([-1, 1], n)
        x = np.fft.ifft(sym)
    elif kind == "tone":
        x = np.exp(2j * np.pi * rng.integers(0, n) * np.arange(n) / n)
    else:
        x = rng.normal(size=n) + 1j * rng.normal(size=n)
    peak = max(np.abs(x.real).max(), np.abs(x.imag).max())
    x = x / peak * 32767.0 * 10.0 ** (-level_db / 20.0)
    out = np.zeros((n, 2), dtype=np.int64)
    out[:, 0] = np.clip(np.round(x.real), -32768, 32767)
    out[:, 1] = np.clip(np.round(x.imag), -32768, 32767)
    return out


def rounding_edges(rng, n, shift):
    """Operand pairs whose product lands next to a rounding or saturation edge."""
    va = np.zeros((n, 2), dtype=np.int64)
    vb = np.zeros((n, 2), dtype=np.int64)
    half = 1 << (shift - 1)
    for i in range(n):
        edge = int(rng.choice([32767, 32768, -32768, -32769, 0, 1, -1, 12345]))
        delta = int(rng.choice([-half - 1, -half, -half + 1, half - 1, half, half + 1, 0]))
        y = (edge << shift) + delta
        scale = min(shift + 1, 14)
        b_re = 1 << scale
        a_re = int(np.clip(y >> scale, -32768, 32767))
        a_im = a_re * b_re - y
        va[i] = (a_re, a_im)
        vb[i] = (b_re, 1)
    assert -32768 <= va.min() and va.max() <= 32767
    return va, vb


def desc_words(bank, base, count, mode=AM_LINEAR, step=0, direction=DIR_READ, lo=0, hi=1023):
    w0 = (base & 0x3FF) | ((step & 0x7FF) << 10) | ((count & 0x7FF) << 21)
    w1 = (lo & 0x3FF) | ((hi & 0x3FF) << 10) | ((bank & 0xF) << 20) | ((mode & 7) << 24)
    w1 |= (direction & 1) << 27
    return w0, w1, dict(bank=bank, base=base, count=count, mode=mode, step=step)


def pack(word):
    return (int(word[0]) & 0xFFFF) | ((int(word[1]) & 0xFFFF) << 16)


# =============================================================================
# Random job mix
# =============================================================================


def random_jobs(spec, rng):
    """Expand a random mix description into a job list, from the case seed."""
    jobs = []
    sizes = spec.get("fft_sizes", [16, 64, 256])
    ops = spec.get("ops", ["fft", "fft", "dot", "vmul", "corr", "matvec"])
    for _ in range(spec["jobs"]):
        op = str(rng.choice(ops))
        banks = [int(b) for b in rng.permutation(16)[:3]]
        job = dict(op=op, group=int(rng.integers(1, 4)), gap=int(rng.integers(0, 30)),
                   level_db=int(rng.integers(0, 49)), deadline=int(rng.integers(0, 5000)),
                   armed=int(rng.integers(0, 2)), fast=int(rng.random() < 0.1),
                   wait_cpl=int(rng.random() < 0.2))
        if op == "fft":
            n = int(rng.choice(sizes))
            job.update(size=n, inverse=int(rng.integers(0, 2)), scan=int(rng.random() < 0.8),
                       a=[banks[0], n * int(rng.integers(0, 1024 // n))],
                       b=[banks[1], n * int(rng.integers(0, 1024 // n))])
        else:
            job.update(shift=int(rng.integers(0, 24)), conj=int(rng.integers(0, 2)),
                       data=str(rng.choice(["normal", "normal", "max"])))
            if op == "corr":
                taps = int(rng.integers(1, 40))
                lags = int(rng.integers(1, 24))
                job.update(count_a=taps + lags - 1, count_b=taps, lags=lags,
                           a=[banks[0], int(rng.integers(0, 1024 - taps - lags))],
                           b=[banks[1], int(rng.integers(0, 1024 - taps))],
                           d=[banks[2], int(rng.integers(0, 1024 - lags))])
            elif op == "vsum":
                lane_sum = int(rng.integers(1, 3))
                group = 2 if lane_sum == 1 else 4
                count = group * int(rng.integers(1, 1024 // group + 1))
                job.update(count=count, sum=lane_sum,
                           align=[int(v) for v in rng.integers(0, 16, size=4)]
                           if rng.random() < 0.5 else [0, 0, 0, 0],
                           a=[banks[0], int(rng.integers(0, 1024 - count + 1))],
                           b=[banks[1], int(rng.integers(0, 1024 - count + 1))],
                           d=[banks[2], int(rng.integers(0, 1024 - count // group + 1))])
            elif op == "matvec":
                count = 4 * int(rng.integers(1, 40))
                job.update(count=count, count_b=16, rows=int(rng.integers(1, 5)),
                           cols=int(rng.integers(1, 5)),
                           a=[banks[0], int(rng.integers(0, 1024 - count))],
                           b=[banks[1], int(rng.integers(0, 1024 - 16))],
                           d=[banks[2], int(rng.integers(0, 1024 - count))])
            else:
                count = int(rng.integers(1, 300))
                job.update(count=count,
                           a=[banks[0], int(rng.integers(0, 1024 - count))],
                           b=[banks[1], int(rng.integers(0, 1024 - count))],
                           d=[banks[2], int(rng.integers(0, 1024 - count))])
        jobs.append(job)
    return jobs


# =============================================================================
# Case build
# =============================================================================


def build(case, seed):
    rng = np.random.default_rng(seed)
    banks = rng.integers(-32768, 32768, size=(16, 1024, 2)).astype(np.int64)
    if "random" in case:
        case = dict(case)
        case["jobs"] = random_jobs(case["random"], rng)
        case["backpressure"] = int(rng.integers(0, 45))
        case["write_latency"] = int(rng.integers(1, 9))
    jobs = case["jobs"]
    compare = 0xFFFF
    words = []
    init = None

    # Inputs first, so every job sees its own data. A preloaded input is
    # written by the testbench just before its job is issued.
    preload = []
    preload_at = {}
    for index, job in enumerate(jobs):
        op = job["op"]
        level = job.get("level_db", 0)
        kind = job.get("data", "ofdm" if op == "fft" else "normal")
        if op == "fft":
            n = job["size"]
            bank, base = job["a"]
            data = signal(rng, n, level, kind)
            if job.get("preload", 0):
                preload_at[index] = (len(preload) + 1, n, bank, base, data)
                preload += [pack(w) for w in data]
            else:
                banks[bank, base:base + n] = data
        elif op == "vmul" and kind == "edges":
            a_bank, a_base = job["a"]
            b_bank, b_base = job["b"]
            count = job["count"]
            va, vb = rounding_edges(rng, count, job["shift"])
            banks[a_bank, a_base:a_base + count] = va
            banks[b_bank, b_base:b_base + count] = vb
        elif op == "vsum":
            count = job["count"]
            for slot in ("a", "b"):
                bank, base = job[slot]
                info = dict(base=base, mode=MODES[job.get(slot + "_mode", "linear")],
                            step=job.get(slot + "_step", 0))
                addr = [model.element_address(info, e) for e in range(count)]
                banks[bank, addr] = signal(rng, count, level, kind)
        elif op in ("dot", "vmul", "corr", "matvec"):
            for slot in ("a", "b"):
                bank, base = job[slot]
                count = job.get("count_" + slot, job.get("count", 64))
                banks[bank, base:base + count] = signal(rng, count, level, kind)
    init = banks.copy()

    for index, job in enumerate(jobs):
        op = OPS[job["op"]]
        param0 = 0
        param1 = 0
        descs = []
        model_desc = {}
        if job["op"] == "fft":
            n = job["size"]
            size = {16: 0, 64: 1, 256: 2, 1024: 3}[n]
            digits = size + 2
            scan = job.get("scan", 1)
            param0 = size | (job.get("inverse", 0) << 2) | (scan << 3) | (job.get("h_in", 0) << 4)
            a_bank, a_base = job["a"]
            b_bank, b_base = job["b"]
            if scan:
                descs.append(desc_words(a_bank, a_base, n))
            else:
                descs.append(desc_words(a_bank, a_base, n, AM_FFT, digits | (1 << 6)))
            descs.append(desc_words(b_bank, b_base, n, AM_FFT, digits, DIR_WRITE))
            if "d" in job:
                d_bank, d_base = job["d"]
                descs.append(desc_words(d_bank, d_base, n, direction=DIR_WRITE))
        else:
            param0 = job.get("shift", 0) | (job.get("conj", 0) << 5)
            param0 |= (job.get("rows", 4) - 1) << 8 | (job.get("cols", 4) - 1) << 10
            count = job.get("count", 64)
            a_bank, a_base = job["a"]
            b_bank, b_base = job["b"]
            if job["op"] == "vsum":
                group = 2 if job["sum"] == 1 else 4
                param0 |= (job["sum"] & 3) << 6
                for lane, value in enumerate(job.get("align", [0, 0, 0, 0])):
                    param1 |= (value & 0xF) << (4 * lane)
                for slot, direction in (("a", DIR_READ), ("b", DIR_READ), ("d", DIR_WRITE)):
                    bank, base = job[slot]
                    n = job.get("count_" + slot, count if slot != "d" else count // group)
                    descs.append(desc_words(bank, base, n, MODES[job.get(slot + "_mode", "linear")],
                                            job.get(slot + "_step", 0), direction))
            elif job["op"] == "corr":
                taps = job["count_b"]
                descs.append(desc_words(a_bank, a_base, taps))
                descs.append(desc_words(b_bank, b_base, taps))
                d_bank, d_base = job["d"]
                descs.append(desc_words(d_bank, d_base, job["lags"], direction=DIR_WRITE))
            elif job["op"] == "matvec":
                descs.append(desc_words(a_bank, a_base, count))
                descs.append(desc_words(b_bank, b_base, 16))
                d_bank, d_base = job["d"]
                descs.append(desc_words(d_bank, d_base, count, direction=DIR_WRITE))
            else:
                descs.append(desc_words(a_bank, a_base, count))
                descs.append(desc_words(b_bank, b_base, count))
                if job["op"] in ("vmul", "bad"):
                    d_bank, d_base = job["d"]
                    descs.append(desc_words(d_bank, d_base, count, direction=DIR_WRITE))
        # Deliberately wrong configurations: a descriptor field changed, a
        # different descriptor mask or an undefined op code
        for slot, field, value in job.get("corrupt", []):
            info = dict(descs[slot][2])
            w1 = descs[slot][1]
            direction = (w1 >> 27) & 1
            if field == "dir":
                direction = value
            else:
                info[field] = value
            lo, hi = w1 & 0x3FF, (w1 >> 10) & 0x3FF
            descs[slot] = desc_words(info["bank"], info["base"], info["count"], info["mode"],
                                     info["step"], direction, lo, hi)
        if "op_code" in job:
            op = job["op_code"]
        for slot, d in enumerate(descs):
            model_desc[slot] = d[2]
        if index in preload_at:
            _, n, bank, base, data = preload_at[index]
            banks[bank, base:base + n] = data

        kill = job.get("kill", 0)
        queued_kill = job.get("queued_kill", 0)
        fault = job.get("fault", None)
        if job.get("error", 0):
            status, r0, r1 = model.CST_ERROR, 0, 0
        elif kill or queued_kill or fault or job.get("lost", 0):
            if fault:
                status = model.CST_BOUNDS
            elif kill:
                status = model.CST_ABORTED
            else:
                status = NO_CPL
            r0, r1 = 0, 0
            for d in descs:
                compare &= ~(1 << d[2]["bank"])
        else:
            status, r0, r1 = model.run_job(banks, op, model_desc, param0, param1)

        w = [0] * JOB_WORDS
        w[0] = op
        w[1] = param0
        w[2] = job.get("mask", (1 << len(descs)) - 1)
        for slot, d in enumerate(descs):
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
        if index in preload_at:
            w[23], w[24], w[25], w[26], _ = preload_at[index]
        if fault:
            w[27] = fault[0] + 1
            w[28] = fault[1]
        w[29] = job.get("after_reset", 0)
        w[30] = job.get("max_cycles", 0)
        w[31] = param1
        words += w

    header = [0] * HEADER_WORDS
    header[0] = len(jobs)
    header[1] = case.get("backpressure", 0)
    header[2] = case.get("write_latency", 3)
    header[3] = case.get("watchdog", 200000)
    header[4] = compare & 0xFFFF
    header[5] = seed & 0x7FFFFFFF
    header[6] = 1 if preload else 0
    header[7] = case.get("reset_at", 0)
    return header + words, init, banks, preload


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
    words, init, expect, preload = build(case, args.seed)
    if preload:
        write_hex(os.path.join(args.out, "preload.hex"), preload)
    write_hex(os.path.join(args.out, "case.hex"), words)
    write_hex(os.path.join(args.out, "bank_init.hex"), [pack(w) for w in init.reshape(-1, 2)])
    write_hex(os.path.join(args.out, "bank_expect.hex"), [pack(w) for w in expect.reshape(-1, 2)])


if __name__ == "__main__":
    main()
