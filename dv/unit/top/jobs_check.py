#!/usr/bin/env python3
# =============================================================================
# jobs_check.py : job tables for calu_jobs.S, checked against the model
# =============================================================================

# A job that the reference model does not run yet (it returns -1) is checked
# against the NumPy model of the ALU cluster document in dv/unit/calu
# instead, and the summary line counts such jobs apart.

import argparse
import ctypes
import pathlib
import sys
import zlib

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
LIBRARY = ROOT / "build" / "model" / "libak_model.so"
sys.path.insert(0, str(ROOT / "dv" / "unit" / "calu"))
import calu_model  # noqa: E402

TABLE = 0x10000
MBOX_BASE = 0x11800
ENTRY_WORDS = 16
BANK_BASE = 0x80000
MASKS = {1: 0, 3: 1, 5: 2, 7: 3}
CMAC0, CMAC1, CALU = 0, 1, 2
DOT, CORR, VMUL, MATVEC = 2, 3, 4, 5
CALU_OPS = [1, 2, 3, 4, 5, 6, 7, 8]
INPUT_WORDS = 256
PAIR_INPUT_WORDS = 512


def seed_number(name):
    return zlib.crc32(name.encode()) % 100000


def desc(bank, base, count, direction=0):
    w0 = (base & 0x3FF) | ((count & 0x7FF) << 21)
    w1 = (1023 << 10) | ((bank & 0xF) << 20) | ((direction & 1) << 27)
    return w0, w1


class Context:
    def __init__(self, ctx, group, banks):
        self.ctx = ctx
        self.group = group
        self.banks = banks
        self.jobs = []
        self.next_out = {}

    def out_region(self, bank, words, low=0):
        base = self.next_out.get(bank, low)
        if base + words > 1024:
            base = low
        self.next_out[bank] = base + words
        return base


# =============================================================================
# Generation
# =============================================================================


def cmac_job(rng, ctx, unit, a_bank, b_bank, d_bank):
    op = int(rng.choice([DOT, CORR, VMUL, MATVEC]))
    shift = int(rng.integers(8, 20))
    conj = int(rng.integers(0, 2))
    param0 = shift | (conj << 5)
    if op == DOT:
        n = int(rng.integers(1, 250))
        descs = [desc(a_bank, int(rng.integers(0, INPUT_WORDS - n)), n),
                 desc(b_bank, int(rng.integers(0, INPUT_WORDS - n)), n)]
        mask = 3
    elif op == VMUL:
        n = int(rng.integers(1, 250))
        descs = [desc(a_bank, int(rng.integers(0, INPUT_WORDS - n)), n),
                 desc(b_bank, int(rng.integers(0, INPUT_WORDS - n)), n),
                 desc(d_bank, ctx.out_region(d_bank, n), n, 1)]
        mask = 7
    elif op == CORR:
        taps = int(rng.integers(1, 40))
        lags = int(rng.integers(1, 24))
        descs = [desc(a_bank, int(rng.integers(0, INPUT_WORDS - taps - lags)), taps),
                 desc(b_bank, int(rng.integers(0, INPUT_WORDS - taps)), taps),
                 desc(d_bank, ctx.out_region(d_bank, lags), lags, 1)]
        mask = 7
    else:
        vectors = int(rng.integers(1, 60))
        rows = int(rng.integers(1, 5))
        cols = int(rng.integers(1, 5))
        param0 = shift | ((rows - 1) << 8) | ((cols - 1) << 10)
        descs = [desc(a_bank, int(rng.integers(0, INPUT_WORDS - 4 * vectors)), 4 * vectors),
                 desc(b_bank, int(rng.integers(0, INPUT_WORDS - 16)), 16),
                 desc(d_bank, ctx.out_region(d_bank, 4 * vectors), 4 * vectors, 1)]
        mask = 7
    return dict(unit=unit, op=op, mask=mask, descs=descs, param=[param0, 0, 0, 0])


def calu_job(rng, ctx, op, a_bank, b_bank, d_bank):
    n = int(rng.integers(1, 100))
    param = [0, 0, 0, 0]
    a = desc(a_bank, int(rng.integers(0, INPUT_WORDS - n)), n)
    b = desc(b_bank, int(rng.integers(0, INPUT_WORDS - n)), n)
    words = n
    if op == calu_model.OP_MAG2:
        param[0] = int(rng.integers(0, 32)) << 8
    elif op == calu_model.OP_MAX:
        param[0] = int(rng.integers(0, 2))
    elif op == calu_model.OP_ROT:
        param[1] = int(rng.integers(0, 2**32))
        param[2] = int(rng.integers(0, 2**32))
    elif op == calu_model.OP_DEMAP:
        mod = int(rng.integers(0, 5))
        weight = int(rng.integers(0, 2))
        param[0] = mod | (weight << 3) | (int(rng.integers(10, 26)) << 8)
        param[1] = int(rng.integers(1, 4096)) | (int(rng.integers(1, 65536)) << 16)
        words = (n * calu_model.BITS_PER_SYMBOL[mod] + 3) // 4
    if op in (calu_model.OP_ADD, calu_model.OP_SUB) or (op == calu_model.OP_DEMAP and param[0] & 8):
        descs = [a, b]
        mask = 3
    else:
        descs = [a, (0, 0)]
        mask = 1
    if op != calu_model.OP_MAX:
        descs.append(desc(d_bank, ctx.out_region(d_bank, words), words, 1))
        mask |= 4
    return dict(unit=CALU, op=op, mask=mask, descs=descs, param=param)


def generate(test, seed, path):
    rng = np.random.default_rng(seed_number(seed))
    contexts = [Context(c, c + 1, [4 * c + k for k in range(4)]) for c in range(4)]

    if test.startswith("jobs"):
        # Contexts 0 and 1 run the same program on either MAC cluster at random
        for c in (0, 1):
            ctx = contexts[c]
            for _ in range(12):
                unit = int(rng.integers(0, 2))
                ctx.jobs.append(cmac_job(rng, ctx, unit, ctx.banks[0], ctx.banks[1], ctx.banks[2]))

        # Context 2 runs every ALU cluster operation twice, and context 3
        # mixes the three clusters
        ctx = contexts[2]
        for op in CALU_OPS * 2:
            ctx.jobs.append(calu_job(rng, ctx, op, ctx.banks[0], ctx.banks[1], ctx.banks[2]))

        # Two refused jobs, each followed by a good one: a modulation out of
        # range and an output count that does not match the input
        bad = calu_job(rng, ctx, calu_model.OP_DEMAP, ctx.banks[0], ctx.banks[1], ctx.banks[2])
        bad["param"][0] = (bad["param"][0] & ~7) | 6
        bad["refused"] = 1
        ctx.jobs.insert(3, bad)
        bad = calu_job(rng, ctx, calu_model.OP_ROT, ctx.banks[0], ctx.banks[1], ctx.banks[2])
        w0, w1 = bad["descs"][2]
        bad["descs"][2] = ((w0 & ~(0x7FF << 21)) | ((((w0 >> 21) + 1) & 0x7FF) << 21), w1)
        bad["refused"] = 1
        ctx.jobs.insert(9, bad)
        ctx = contexts[3]
        for _ in range(16):
            unit = int(rng.integers(0, 3))
            if unit == CALU:
                op = int(rng.choice(CALU_OPS))
                ctx.jobs.append(calu_job(rng, ctx, op, ctx.banks[0], ctx.banks[1], ctx.banks[2]))
            else:
                ctx.jobs.append(cmac_job(rng, ctx, unit, ctx.banks[0], ctx.banks[1], ctx.banks[2]))
    else:
        # Context 3 alone issues pairs to two units back to back, the first
        # job longer by a sweep of beats, so that some pairs complete in the
        # same cycle
        ctx = contexts[3]
        sweeps = [((CMAC0, CMAC1), range(46, 55)), ((CMAC1, CMAC0), range(46, 55)),
                  ((CMAC0, CALU), range(36, 61))]
        for (first_unit, second_unit), extras in sweeps:
            for extra in extras:
                n = int(rng.integers(8, 40))
                first = dict(unit=first_unit, op=DOT, mask=3, chain=1, slot=1,
                             descs=[desc(12, 0, n + 4 * extra), desc(13, 0, n + 4 * extra)],
                             param=[14, 0, 0, 0])
                if second_unit == CALU:
                    second = dict(unit=CALU, op=calu_model.OP_MAG2, mask=5, slot=2,
                                  descs=[desc(14, 0, n), (0, 0), desc(15, ctx.out_region(15, n, 512), n, 1)],
                                  param=[12 << 8, 0, 0, 0])
                else:
                    second = dict(unit=second_unit, op=DOT, mask=3, slot=2,
                                  descs=[desc(14, 0, n), desc(15, 0, n)], param=[14, 0, 0, 0])
                ctx.jobs += [first, second]

    lines = [f"need {2 if test.startswith('pairs') else 0}"]
    base = TABLE + 4 * ENTRY_WORDS
    for ctx in contexts:
        ctx.table = base
        lines.append(f"dtcm {TABLE + 4 * ctx.ctx:x} {base:x}")
        base += 4 * ENTRY_WORDS * (len(ctx.jobs) + 2)
    assert base <= MBOX_BASE, "job tables reach the mailbox"
    for ctx in contexts:
        bank_mask = sum(1 << b for b in ctx.banks)
        lines.append(f"ctx {ctx.ctx} {ctx.group} {bank_mask:x}")
        base = ctx.table
        lines.append(f"dtcm {base:x} {bank_mask:x}")
        for index, job in enumerate(ctx.jobs):
            control = ((job["op"] - 1) | (MASKS[job["mask"]] << 3) | (job.get("slot", 0) << 5)
                       | (job["unit"] << 7) | (job.get("chain", 0) << 16))
            words = [control]
            for d in range(3):
                words += list(job["descs"][d]) if d < len(job["descs"]) else [0, 0]
            words += job["param"]
            entry = base + 4 * ENTRY_WORDS * (index + 1)
            for k, w in enumerate(words):
                lines.append(f"dtcm {entry + 4 * k:x} {w & 0xFFFFFFFF:x}")
        end = base + 4 * ENTRY_WORDS * (len(ctx.jobs) + 1)
        lines.append(f"dtcm {end:x} 0")
        for index in range(len(ctx.jobs)):
            entry = base + 4 * ENTRY_WORDS * (index + 1)
            lines.append(f"slot {entry + 44:x}")
        # Input banks, random full scale, in the words that jobs read
        if not ctx.jobs:
            continue
        pairs = test.startswith("pairs")
        words = PAIR_INPUT_WORDS if pairs else INPUT_WORDS
        for bank in ctx.banks if pairs else ctx.banks[:2]:
            data = rng.integers(0, 2**32, size=words)
            for w in range(words):
                lines.append(f"bank {bank} {w} {int(data[w]):x}")
        for job in ctx.jobs:
            if job["mask"] & 4 and not job.get("refused"):
                w0, w1 = job["descs"][2]
                count = (w0 >> 21) & 0x7FF
                lines.append(f"read {(w1 >> 20) & 0xF} {w0 & 0x3FF} {count}")
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")


# =============================================================================
# Check
# =============================================================================


def read_case(path):
    contexts = {}
    dtcm = {}
    banks = np.zeros((16, 1024), dtype=np.uint64)
    need = 0
    for line in open(path):
        parts = line.split()
        if parts[0] == "need":
            need = int(parts[1])
        elif parts[0] == "ctx":
            contexts[int(parts[1])] = int(parts[2])
        elif parts[0] == "dtcm":
            dtcm[int(parts[1], 16)] = int(parts[2], 16)
        elif parts[0] == "bank":
            banks[int(parts[1]), int(parts[2])] = int(parts[3], 16)
    return contexts, dtcm, banks, need


def read_results(path):
    dtcm = {}
    banks = {}
    same = None
    for line in open(path):
        parts = line.split()
        if parts[0] == "dtcm":
            try:
                dtcm[int(parts[1], 16)] = int(parts[2], 16)
            except ValueError:
                dtcm[int(parts[1], 16)] = None
        elif parts[0] == "bank":
            try:
                banks[(int(parts[1]), int(parts[2]))] = int(parts[3], 16)
            except ValueError:
                banks[(int(parts[1]), int(parts[2]))] = None
        elif parts[0] == "same":
            same = int(parts[1])
    return dtcm, banks, same


def check(case_path, result_path):
    if not LIBRARY.exists():
        print(f"jobs_check: {LIBRARY} missing (dv/model/build.sh builds it)")
        return 1
    lib = ctypes.CDLL(str(LIBRARY))
    lib.ak_model_read_word.restype = ctypes.c_uint32
    contexts, dtcm, banks, min_same = read_case(case_path)
    got_dtcm, got_banks, same = read_results(result_path)
    for b in range(16):
        for w in range(1024):
            lib.ak_model_load_word(BANK_BASE + 0x1000 * b + 4 * w, int(banks[b, w]))

    failures = 0
    used = {"model": 0, "numpy": 0}
    for ctx in sorted(contexts):
        entry = dtcm[TABLE + 4 * ctx] + 4 * ENTRY_WORDS
        index = 0
        while dtcm.get(entry, 0):
            w = [dtcm.get(entry + 4 * k, 0) for k in range(ENTRY_WORDS)]
            control = w[0]
            op = (control & 7) + 1
            mask = [1, 3, 5, 7][(control >> 3) & 3]
            unit = (control >> 7) & 3
            descs = (ctypes.c_uint32 * 8)(*w[1:7], 0, 0)
            params = (ctypes.c_uint32 * 4)(*w[7:11])
            result = (ctypes.c_uint32 * 2)()
            status = lib.ak_model_run_job(unit, op, mask, descs, params, result)
            r0, r1 = result[0], result[1]
            if status >= 0:
                used["model"] += 1
            elif unit == CALU:
                used["numpy"] += 1
                status, r0, r1 = numpy_calu(lib, op, mask, w)
            else:
                print(f"FAIL ctx {ctx} job {index}: the model does not run unit {unit} op {op}")
                failures += 1
                status, r0, r1 = -1, 0, 0
            seen = [got_dtcm.get(entry + 4 * k) for k in (11, 12, 13)]
            want = [0x80000000 | (status << 4) | unit, r0, r1]
            if seen != want:
                print(f"FAIL ctx {ctx} job {index} unit {unit} op {op}: slot "
                      + " ".join("none" if s is None else f"{s:08x}" for s in seen)
                      + ", model " + " ".join(f"{x:08x}" for x in want))
                failures += 1
            entry += 4 * ENTRY_WORDS
            index += 1
        print(f"jobs_check: context {ctx}: {index} jobs compared")

    bad_words = 0
    for (bank, word), value in sorted(got_banks.items()):
        model = lib.ak_model_read_word(BANK_BASE + 0x1000 * bank + 4 * word)
        if model != value:
            if bad_words < 10:
                seen = "unknown" if value is None else f"{value:08x}"
                print(f"FAIL bank {bank} word {word}: {seen}, model {model:08x}")
            bad_words += 1
    if bad_words:
        failures += 1
    print(f"jobs_check: {len(got_banks)} output words compared, {bad_words} differ")
    print(f"jobs_check: {used['model']} jobs against the reference model, "
          f"{used['numpy']} ALU cluster jobs against the NumPy model of its document")
    if same is None or same < min_same:
        print(f"FAIL same-cycle completions for one context: {same}, at least {min_same} wanted")
        failures += 1
    else:
        print(f"jobs_check: {same} same-cycle completion pairs for one context")
    print(f"jobs_check: {failures} failure(s)")
    return 1 if failures else 0


def numpy_calu(lib, op, mask, w):
    fields = {s: calu_model.desc_fields(w[1 + 2 * s], w[2 + 2 * s]) for s in range(3) if mask >> s & 1}
    params = w[7:11]
    if not calu_model.config_ok(op, mask, fields, params):
        return calu_model.CST_ERROR, 0, 0

    def read(field):
        n = calu_model.full(fields[0]["count"])
        return [lib.ak_model_read_word(BANK_BASE + 0x1000 * field["bank"] + 4 * (field["base"] + e))
                for e in range(n)]

    a = read(fields[0])
    b = read(fields[1]) if 1 in fields else []
    status, r0, r1, out = calu_model.run_job(a, b, op, params)
    if 2 in fields:
        d = fields[2]
        for e, value in enumerate(out):
            lib.ak_model_load_word(BANK_BASE + 0x1000 * d["bank"] + 4 * (d["base"] + e), value)
    return status, r0, r1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    g = sub.add_parser("gen")
    g.add_argument("test")
    g.add_argument("seed")
    g.add_argument("path")
    c = sub.add_parser("check")
    c.add_argument("cases")
    c.add_argument("results")
    args = parser.parse_args()
    if args.command == "gen":
        generate(args.test, args.seed, args.path)
        return 0
    return check(args.cases, args.results)


if __name__ == "__main__":
    sys.exit(main())
