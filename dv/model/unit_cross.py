#!/usr/bin/env python3
# =============================================================================
# unit_cross.py : model jobs against the unit testbenches' own models
# =============================================================================

# Each unit testbench holds its RTL to a model of its own, written from the
# same unit document. Agreement on random jobs here ties that RTL to this
# model; a difference is a disagreement in reading the document.

import argparse
import importlib
import pathlib
import sys
import zlib

import numpy as np

import ak_job
import vit_check

ROOT = pathlib.Path(__file__).resolve().parents[2]
MODELS = {"calu": "calu_model", "vit": "vit_model", "bit": "bit_ref"}


def load(unit, folder):
    folder = pathlib.Path(folder or ROOT / "dv" / "unit" / unit)
    path = folder / f"{MODELS[unit]}.py"
    if not path.exists():
        raise FileNotFoundError(f"{path} missing")
    sys.dont_write_bytecode = True
    sys.path.insert(0, str(folder))
    return importlib.import_module(MODELS[unit])


def random_words(rng, count):
    return rng.integers(0, 2 ** 32, count, dtype=np.uint64).astype(np.uint32)


# =============================================================================
# CALU
# =============================================================================


def cross_calu(model, rng, rounds):
    differences = 0
    bits_per_symbol = [1, 2, 4, 6, 8]
    for _ in range(rounds):
        op = int(rng.integers(1, 9))
        n = int(rng.integers(1, 400))
        a, b = random_words(rng, n), random_words(rng, n)
        p0 = int(rng.integers(0, 2 ** 32))
        if op == 8:
            p0 = (p0 & ~7) | int(rng.integers(0, 5))
        params = [p0, int(rng.integers(0, 2 ** 32)), int(rng.integers(0, 2 ** 32)), 0]
        weight = op == 8 and (p0 >> 3) & 1
        d_count = n if op != 8 else (n * bits_per_symbol[p0 & 7] + 3) // 4
        banks = np.zeros((16, 1024), np.uint32)
        banks[3, :n], banks[4, :n] = a, b
        descs = [ak_job.desc(3, count=n), ak_job.desc(4, count=n) if op in (1, 2) or weight else None,
                 None if op == 5 else ak_job.desc(5, count=d_count & 0x3FF, direction=1)]
        image, status, results = ak_job.run("calu", op, descs, params, banks)
        other = model.run_job([int(x) for x in a], [int(x) for x in b], op, params)
        mine = [int(x) for x in image[5, :len(other[3])]]
        if (status, results[0], results[1]) != tuple(other[:3]) or mine != [int(x) for x in other[3]]:
            differences += 1
            print(f"FAIL calu op {op} n={n}: model {status} {results}, unit model {other[:3]}")
    return differences


# =============================================================================
# VIT
# =============================================================================


def cross_vit(model, rng, rounds):
    differences = 0
    for trial in range(rounds):
        rate = list(vit_check.RATES)[trial % 4]
        period, keep0, keep1 = vit_check.RATES[rate]
        steps = int(rng.integers(5, 1500))
        trunc, equal = int(rng.integers(0, 2)), int(rng.integers(0, 2))

        def taken(first, last):
            return sum(((keep0 >> (t % period)) & 1) + ((keep1 >> (t % period)) & 1) for t in range(first, last))

        values = rng.integers(-32, 32, taken(0, steps))
        cuts = sorted(set(int(c) for c in rng.integers(1, steps, int(rng.integers(0, 4)))))
        bounds = [0] + cuts + [steps]
        banks = np.zeros((16, 1024), np.uint32)
        consumed = 0
        for j in range(len(bounds) - 1):
            first, last = int(j == 0), int(j == len(bounds) - 2)
            need = taken(bounds[j], bounds[j + 1])
            part = vit_check.soft_words(values[consumed:consumed + need])
            consumed += need
            banks[6, :] = 0
            banks[6, :len(part)] = part
            count = len(part) & 0x3FF
            params = model.make_param(vit_check.G0, vit_check.G1, first, last, 1 - first, trunc, equal,
                                      bounds[j + 1] - bounds[j], 900, vit_check.RATES[rate])
            before = banks.copy()
            image, status, results = ak_job.run("vit", 1, [ak_job.desc(6, count=count), ak_job.desc(7, count=300)],
                                                params, banks)
            other = model.decode_job(1, 3, model.Desc(6, 0, count), model.Desc(7, 0, 300), params,
                                     lambda bank, word: int(before[bank, word]))
            expect = before.copy()
            for bank, word, value in other[3]:
                expect[bank, word] = value
            if (status, results[0], results[1]) != tuple(other[:3]) or not np.array_equal(image, expect):
                differences += 1
                print(f"FAIL vit rate {rate} L={steps} job {j} of cuts {cuts}: model {status} {results}, "
                      f"unit model {other[:3]}, {int(np.sum(image != expect))} words differ")
                break
            banks = image
            if status != 0:
                break
    return differences


# =============================================================================
# BIT
# =============================================================================


def cross_bit(model, rng, rounds):
    differences = 0
    done = 0
    while done < rounds:
        op = int(rng.integers(1, 7))
        if op == 1:
            p0 = int(rng.integers(1, 60)) | int(rng.integers(1, 40)) << 11 | int(rng.integers(0, 4)) << 22
        elif op == 2:
            p0 = int(rng.integers(1, 2049))
        elif op == 3:
            p0 = int(rng.integers(1, 5000)) | int(rng.integers(0, 2)) << 16
        elif op == 4:
            width, refin, n = int(rng.integers(1, 33)), int(rng.integers(0, 2)), int(rng.integers(1, 4000))
            n = n if refin else max(8, n - n % 8)
            p0 = n | width << 16 | refin << 22 | int(rng.integers(0, 2)) << 23
        else:
            p0 = int(rng.integers(1, 4097)) | int(rng.integers(0, 32)) << 16
        params = [p0] + [int(rng.integers(1, 2 ** 32)) for _ in range(3)]
        refused, counts = model.job_counts(op, params)
        if refused or any(c > 1024 for c in counts.values()):
            continue
        done += 1
        banks = random_words(rng, 16 * 1024).reshape(16, 1024)
        if op == 2:
            total = p0 & 0xFFF
            table = rng.integers(0, total + 20, 2 * counts[2])
            banks[4, :counts[2]] = table[0::2] | table[1::2] << 16
        descs = [ak_job.desc(2, count=counts[0] & 0x3FF),
                 ak_job.desc(3, count=counts[1] & 0x3FF, direction=1) if 1 in counts else None,
                 ak_job.desc(4, count=counts[2] & 0x3FF) if 2 in counts else None]
        image, status, results = ak_job.run("bit", op, descs, params, banks)
        words, other = model.run(op, params, [int(x) for x in banks[2, :counts[0]]],
                                 [int(x) for x in banks[4, :counts.get(2, 0)]])
        mine = [int(x) for x in image[3, :len(words)]]
        if status != 0 or tuple(results) != tuple(other) or mine != [int(x) for x in words]:
            differences += 1
            print(f"FAIL bit op {op} param {p0:#x}: model {status} {results}, unit model {other}")
    return differences


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit", choices=sorted(MODELS))
    parser.add_argument("--seed", default="amber")
    parser.add_argument("--rounds", type=int, default=60)
    parser.add_argument("--model-dir", help="folder of the unit model (default dv/unit/UNIT)")
    args = parser.parse_args()
    try:
        model = load(args.unit, args.model_dir)
    except (FileNotFoundError, ImportError) as error:
        print(f"unit_cross: {error}", file=sys.stderr)
        return 2
    rng = np.random.default_rng(zlib.crc32(f"{args.unit}-{args.seed}".encode()))
    differences = {"calu": cross_calu, "vit": cross_vit, "bit": cross_bit}[args.unit](model, rng, args.rounds)
    print(f"unit_cross: {args.unit}: {args.rounds} jobs or chains, {differences} difference(s)")
    return 1 if differences else 0


if __name__ == "__main__":
    sys.exit(main())
