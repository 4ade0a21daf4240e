#!/usr/bin/env python3
# =============================================================================
# fft_check.py : FFT cases and bit-exact check for the top-level tests
# =============================================================================

import argparse
import sys
import zlib
from pathlib import Path

import numpy as np

SQNR_MIN_DB = 60.0

# -----------------------------------------------------------------------------
# Test table: per round, the jobs (size, inverse, level in dB below full scale)
# -----------------------------------------------------------------------------

TESTS = {
    "fft_16":          [[(16, 0, 0)], [(16, 1, 24)], [(16, 0, 48)]],
    "fft_64":          [[(64, 0, 0)], [(64, 1, 24)], [(64, 1, 48)]],
    "fft_256":         [[(256, 0, 3)], [(256, 1, 0)], [(256, 0, 48)]],
    "fft_1024":        [[(1024, 0, 0)], [(1024, 1, 36)]],
    "fft_back_to_back": [[(256, 0, 0), (64, 1, 30)], [(16, 1, 6), (16, 0, 42)]],
    "fft_mix":         None,
    "fft4_256":        [[(256, 0, 0), (256, 1, 9), (256, 0, 27), (256, 1, 45)]],
    "fftkill_1024":    [[(1024, 0, 0), (256, 1, 12)], [(1024, 1, 3)]],
}

# Job 0 of a round is captured from the sample port; job 1 is loaded by APB
SOURCE_CAPTURE = 0
SOURCE_APB = 1


def seed_number(name):
    return zlib.crc32(name.encode())


def make_input(rng, size, level_db):
    """12-bit complex samples whose largest component is level_db below full scale."""
    peak = 2047.0 * 10.0 ** (-level_db / 20.0)
    x = rng.standard_normal(size) + 1j * rng.standard_normal(size)
    x *= peak / np.max(np.abs(np.concatenate([x.real, x.imag])))
    re = np.clip(np.round(x.real), -2048, 2047).astype(np.int64)
    im = np.clip(np.round(x.imag), -2048, 2047).astype(np.int64)
    return re, im


# -----------------------------------------------------------------------------
# Arithmetic of the MAC cluster FFT
# -----------------------------------------------------------------------------

def twiddle_table():
    t = np.arange(256)
    cos = np.round(16384 * np.cos(2 * np.pi * t / 1024)).astype(np.int64)
    sin = np.round(16384 * np.sin(2 * np.pi * t / 1024)).astype(np.int64)
    return cos, sin


COS, SIN = twiddle_table()


def twiddle(index, inverse):
    quadrant = index >> 8
    t = index & 255
    c, s = COS[t], SIN[t]
    re = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c, -s, -c])
    im = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [-s, -c, s])
    if np.any(quadrant > 2):
        raise ValueError("twiddle index above 767")
    return re, (-im if inverse else im)


def headroom16(v):
    v = np.asarray(v, dtype=np.int64)
    magnitude = np.where(v < 0, -v - 1, v)
    bits = np.zeros_like(magnitude)
    for bit in range(16):
        bits = np.where(magnitude >> bit != 0, bit + 1, bits)
    return 15 - bits


def block_headroom(words):
    return int(np.min(headroom16(words)))


def round_half_even(y, k):
    q = y >> k
    r = y - (q << k)
    half = 1 << (k - 1)
    up = (r > half) | ((r == half) & ((q & 1) == 1))
    return q + up.astype(np.int64)


def stage_offset(beat, lane, digits, position, reverse):
    off = ((beat >> (2 * position)) << (2 * (position + 1))) | (lane << (2 * position)) \
        | (beat & ((1 << (2 * position)) - 1))
    if reverse:
        rev = np.zeros_like(off)
        for d in range(digits):
            rev |= ((off >> (2 * d)) & 3) << (2 * (digits - 1 - d))
        off = rev
    return off


def cluster_fft(x16, inverse):
    """Return (bank A, bank B, exponent, result word 1, status) after the job."""
    n = len(x16)
    digits = {16: 2, 64: 3, 256: 4, 1024: 5}[n]
    banks = [x16.copy(), np.zeros((n, 2), dtype=np.int64)]
    beats = np.arange(n // 4)
    head = block_headroom(x16)
    exponent = 0
    saturations = 0

    for stage in range(digits):
        src = banks[stage % 2]
        dst = banks[(stage + 1) % 2]
        j = beats % (4 ** stage)
        z = []
        for lane in range(4):
            addr = stage_offset(beats, lane, digits, stage, stage == 0)
            xr, xi = src[addr, 0], src[addr, 1]
            wr, wi = twiddle((lane * j * 4 ** (4 - stage)) % 1024, inverse)
            z.append((xr * wr - xi * wi, xr * wi + xi * wr))
        s02 = (z[0][0] + z[2][0], z[0][1] + z[2][1])
        d02 = (z[0][0] - z[2][0], z[0][1] - z[2][1])
        s13 = (z[1][0] + z[3][0], z[1][1] + z[3][1])
        d13 = (z[1][0] - z[3][0], z[1][1] - z[3][1])
        y0 = (s02[0] + s13[0], s02[1] + s13[1])
        y2 = (s02[0] - s13[0], s02[1] - s13[1])
        y1 = (d02[0] + d13[1], d02[1] - d13[0])
        y3 = (d02[0] - d13[1], d02[1] + d13[0])
        if inverse:
            y1, y3 = y3, y1
        shift = 17 - head
        out = np.zeros((n, 2), dtype=np.int64)
        for lane, y in enumerate((y0, y1, y2, y3)):
            addr = stage_offset(beats, lane, digits, stage, False)
            for part in range(2):
                value = round_half_even(y[part], shift)
                clipped = np.clip(value, -32768, 32767)
                saturations += int(np.count_nonzero(clipped != value))
                out[addr, part] = clipped
        dst[:, :] = out
        exponent += 3 - head
        head = block_headroom(dst)

    out_bank = digits % 2
    word1 = min(saturations, 0xFFFF) | (head << 16) | (out_bank << 20)
    status = 3 if saturations else 0
    return banks[out_bank], exponent, word1, status


# -----------------------------------------------------------------------------
# Case files
# -----------------------------------------------------------------------------

def random_rounds(rng, count):
    """Random sizes, directions and levels, with extra samples and gaps."""
    rounds = []
    for _ in range(count):
        jobs = []
        for _ in range(int(rng.integers(1, 3))):
            jobs.append((int(rng.choice([16, 64, 256, 1024])), int(rng.integers(0, 2)),
                         int(rng.integers(0, 17)) * 3))
        rounds.append(jobs)
    return rounds


def generate(test, seed, path):
    rng = np.random.default_rng(seed_number(f"{test}:{seed}"))
    table = random_rounds(rng, 6) if test == "fft_mix" else TESTS[test]
    lines = [f"{len(table)}"]
    for jobs in table:
        # Samples go on arriving into the ring after the block, except when the
        # block fills it, and arrive with a gap of up to 8 cycles in the mix.
        extra = 0 if jobs[0][0] == 1024 or test != "fft_mix" else int(rng.integers(0, 300))
        gap = int(rng.integers(0, 9)) if test == "fft_mix" else 0
        lines.append(f"{len(jobs)} {extra} {gap}")
        for number, (size, inverse, level) in enumerate(jobs):
            re, im = make_input(rng, size, level)
            lines.append(f"{size} {inverse} {number}")
            lines += [f"{r & 0xFFF:03x} {i & 0xFFF:03x}" for r, i in zip(re, im)]
    Path(path).write_text("\n".join(lines) + "\n")


def read_cases(path):
    words = Path(path).read_text().split("\n")
    pos = 0
    rounds = []
    for _ in range(int(words[pos])):
        pos += 1
        jobs = []
        for _ in range(int(words[pos].split()[0])):
            pos += 1
            size, inverse, _source = (int(v) for v in words[pos].split())
            samples = []
            for _ in range(size):
                pos += 1
                samples.append([int(v, 16) for v in words[pos].split()])
            s = np.array(samples, dtype=np.int64)
            s = np.where(s >= 2048, s - 4096, s)
            jobs.append((size, inverse, s))
        rounds.append(jobs)
    return rounds


def read_results(path):
    """Lines: 'job R J N status r0 r1' then N words of the output bank, or 'killed R J'."""
    results = {}
    lines = Path(path).read_text().split("\n")
    pos = 0
    while pos < len(lines):
        fields = lines[pos].split()
        pos += 1
        if fields and fields[0] == "killed":
            results[(int(fields[1]), int(fields[2]))] = None
            continue
        if not fields or fields[0] != "job":
            continue
        rnd, job, size = int(fields[1]), int(fields[2]), int(fields[3])
        status, r0, r1 = (int(v, 16) for v in fields[4:7])
        words = [int(lines[pos + k], 16) for k in range(size)]
        pos += size
        results[(rnd, job)] = (status, r0, r1, words)
    return results


def check(cases, results):
    failures = 0
    for rnd, jobs in enumerate(read_cases(cases)):
        for job, (size, inverse, samples) in enumerate(jobs):
            name = f"round {rnd} job {job} N={size} {'inverse' if inverse else 'forward'}"
            if (rnd, job) not in results:
                print(f"FAIL {name}: no result from the simulation")
                failures += 1
                continue
            if results[(rnd, job)] is None:
                print(f"KILLED {name}: aborted by the test, no result expected")
                continue
            status, r0, r1, words = results[(rnd, job)]
            x16 = samples << 4
            out, exponent, word1, exp_status = cluster_fft(x16, inverse)
            got = np.array([[w & 0xFFFF, w >> 16] for w in words], dtype=np.int64)
            got = np.where(got >= 32768, got - 65536, got)
            r0_signed = r0 - (1 << 32) if r0 >= 1 << 31 else r0

            errors = []
            if status & 0x80000000 == 0:
                errors.append("status word not valid")
            if (status >> 4) & 3 != exp_status:
                errors.append(f"status {(status >> 4) & 3}, expected {exp_status}")
            if r0_signed != exponent:
                errors.append(f"exponent {r0_signed}, expected {exponent}")
            if r1 != word1:
                errors.append(f"result word 1 {r1:08x}, expected {word1:08x}")
            mismatch = np.nonzero(np.any(got != out, axis=1))[0]
            if len(mismatch):
                k = mismatch[0]
                errors.append(f"{len(mismatch)} words differ, first at {k}: "
                              f"{tuple(got[k])} expected {tuple(out[k])}")

            # Accuracy against double precision on the same 16-bit input
            x = x16[:, 0] + 1j * x16[:, 1]
            ref = np.fft.ifft(x) * size if inverse else np.fft.fft(x)
            y = (got[:, 0] + 1j * got[:, 1]) * 2.0 ** r0_signed
            noise = np.sum(np.abs(y - ref) ** 2)
            sqnr = 10 * np.log10(np.sum(np.abs(ref) ** 2) / max(noise, 1e-30))
            if sqnr < SQNR_MIN_DB:
                errors.append(f"SQNR {sqnr:.1f} dB below {SQNR_MIN_DB} dB")

            verdict = "FAIL" if errors else "PASS"
            print(f"{verdict} {name}: E={r0_signed} SQNR={sqnr:.1f} dB"
                  + ("" if not errors else " : " + "; ".join(errors)))
            failures += bool(errors)
    return failures


def words_to_bank(words):
    bank = np.array([[w & 0xFFFF, w >> 16] for w in words], dtype=np.int64)
    return np.where(bank >= 32768, bank - 65536, bank)


def check_pairs(path):
    """Adjacent FFT pairs on one bank: the second transforms the first's output."""
    lines = [line.split() for line in Path(path).read_text().split("\n") if line.strip()]
    failures = 0
    pairs = 0
    pos = 0
    while pos < len(lines):
        if lines[pos][0] != "pair":
            pos += 1
            continue
        gap = int(lines[pos][1])
        x = words_to_bank([int(lines[pos + 1 + k][0], 16) for k in range(16)])
        res = [int(v, 16) for v in lines[pos + 17][1:]]
        got = words_to_bank([int(lines[pos + 18 + k][0], 16) for k in range(16)])
        pos += 34
        pairs += 1
        first, e1, w1, s1 = cluster_fft(x, 0)
        second, e2, w2, s2 = cluster_fft(first, 0)
        expected = [0x80000000 | (s1 << 4), e1 & 0xFFFFFFFF, w1, 0x80000000 | (s2 << 4), e2 & 0xFFFFFFFF, w2]
        errors = []
        if res != expected:
            errors.append("result words " + " ".join(f"{v:08x}" for v in res)
                          + " expected " + " ".join(f"{v:08x}" for v in expected))
        if not np.array_equal(got, second):
            errors.append(f"{int(np.sum(np.any(got != second, axis=1)))} output words differ")
        print(f"{'FAIL' if errors else 'PASS'} pair with {gap} instructions between: E1={e1} E2={e2}"
              + ("" if not errors else " : " + "; ".join(errors)))
        failures += bool(errors)
    if pairs == 0:
        print("FAIL no FFT pair in the result file")
        return 1
    return failures


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    gen = sub.add_parser("gen")
    gen.add_argument("test", choices=sorted(TESTS))
    gen.add_argument("seed")
    gen.add_argument("out")
    chk = sub.add_parser("check")
    chk.add_argument("cases")
    chk.add_argument("results")
    pairs = sub.add_parser("pairs")
    pairs.add_argument("results")
    args = parser.parse_args()

    if args.cmd == "pairs":
        return 1 if check_pairs(args.results) else 0

    if args.cmd == "gen":
        generate(args.test, args.seed, args.out)
        return 0
    if not Path(args.results).exists():
        print(f"FAIL no result file {args.results}")
        return 1
    failures = check(args.cases, read_results(args.results))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
