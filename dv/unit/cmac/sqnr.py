#!/usr/bin/env python3
# =============================================================================
# sqnr.py : FFT SQNR of the RTL against a double-precision FFT
# =============================================================================

import argparse
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_case  # noqa: E402

SIZES = (16, 64, 256, 1024)
LEVELS_DB = tuple(range(0, 49, 3))
SIGNALS = ("ofdm", "normal")
LIMIT_DB = 60.0


def unpack(word):
    re = word & 0xFFFF
    im = (word >> 16) & 0xFFFF
    return (re - 65536 if re >= 32768 else re), (im - 65536 if im >= 32768 else im)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/cmac/sqnr")
    parser.add_argument("--seed", type=int, default=2027)
    args = parser.parse_args()

    jobs = []
    points = []
    for size in SIZES:
        for level in LEVELS_DB:
            for kind in SIGNALS:
                for inverse in (0, 1):
                    jobs.append(dict(op="fft", size=size, inverse=inverse, level_db=level,
                                     data=kind, a=[0, 0], b=[1, 0], preload=1,
                                     wait_cpl=1, group=1))
                    points.append((size, level, kind, inverse))
    case = dict(watchdog=2000000, jobs=jobs)

    os.makedirs(args.out, exist_ok=True)
    words, init, expect, preload = gen_case.build(case, args.seed)
    gen_case.write_hex(os.path.join(args.out, "case.hex"), words)
    gen_case.write_hex(os.path.join(args.out, "bank_init.hex"),
                       [gen_case.pack(w) for w in init.reshape(-1, 2)])
    gen_case.write_hex(os.path.join(args.out, "bank_expect.hex"),
                       [gen_case.pack(w) for w in expect.reshape(-1, 2)])
    gen_case.write_hex(os.path.join(args.out, "preload.hex"), preload)

    dump = os.path.join(args.out, "dump.txt")
    if os.path.exists(dump):
        os.remove(dump)
    sim = subprocess.run(["tools/sim", "-f", "dv/unit/cmac/tb_cmac.f", "--top", "tb",
                          "--seed", "1", "+case=" + args.out, "+dump=" + dump],
                         stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(args.out, "sim.log"), "w") as f:
        f.write(sim.stdout)
    if sim.returncode != 0 or "PASS:" not in sim.stdout:
        print(sim.stdout[-3000:])
        print("sqnr: simulation failed (exit %d)" % sim.returncode)
        return 1

    # Inputs, in job order
    inputs = []
    offset = 0
    for size, _, _, _ in points:
        block = preload[offset:offset + size]
        offset += size
        x = np.array([complex(*unpack(w)) for w in block])
        inputs.append(x)

    # RTL outputs
    outputs = {}
    with open(dump) as f:
        lines = f.read().split("\n")
    i = 0
    while i < len(lines):
        fields = lines[i].split()
        if fields and fields[0] == "job":
            index = int(fields[1])
            exponent = int(fields[3], 16)
            exponent = exponent - (1 << 32) if exponent >= (1 << 31) else exponent
            size = points[index][0]
            data = [unpack(int(w, 16)) for w in lines[i + 1:i + 1 + size]]
            outputs[index] = (int(fields[2]), exponent,
                              np.array([complex(re, im) for re, im in data]))
            i += 1 + size
        else:
            i += 1

    table = {}
    failed = False
    for index, (size, level, kind, inverse) in enumerate(points):
        if index not in outputs:
            print("sqnr: no output for job %d" % index)
            failed = True
            continue
        status, exponent, data = outputs[index]
        x = inputs[index]
        ref = np.fft.ifft(x) * size if inverse else np.fft.fft(x)
        err = np.sum(np.abs(data * 2.0 ** exponent - ref) ** 2)
        value = 10.0 * np.log10(np.sum(np.abs(ref) ** 2) / max(err, 1e-300))
        key = (size, level)
        table[key] = min(table.get(key, 1e9), value)
        if status != 0:
            print("sqnr: job %d status %d" % (index, status))
            failed = True

    print("FFT SQNR of the RTL, dB (worst of forward and inverse, OFDM-like and Gaussian input)")
    print("level dB " + "".join("%9d" % n for n in SIZES))
    for level in LEVELS_DB:
        row = "%8d " % -level
        for size in SIZES:
            value = table.get((size, level), float("nan"))
            row += "%9.1f" % value
            if not value >= LIMIT_DB:
                failed = True
        print(row)
    worst = min(table.values()) if table else float("nan")
    print("worst %.1f dB, limit %.1f dB: %s" % (worst, LIMIT_DB, "FAIL" if failed else "PASS"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
