#!/usr/bin/env python3
# =============================================================================
# vit_check.py : model Viterbi jobs against a floating-point decoder
# =============================================================================

import argparse
import sys
import zlib

import numpy as np

import ak_job
import unit_ref

IN_BANK, OUT_BANK, COPY_BANK = 6, 7, 10
RATES = {"1/2": (1, 0x01, 0x01), "2/3": (2, 0x03, 0x01), "3/4": (3, 0x03, 0x05), "5/6": (5, 0x0B, 0x15)}
G0, G1 = 0x5B, 0x79
MARKER = 0x7E11
SENTINEL = 0xA5A55A5A
DEPTH, SEGMENT = 104, 16
STATE_WORDS, STATE_BASE = 236, 700

failures = 0


def fail(text):
    global failures
    failures += 1
    print("FAIL", text)


# =============================================================================
# Code and channel
# =============================================================================


def trellis(g0=G0, g1=G1):
    # register (u_t .. u_t-6) with the newest bit in bit 6; state r[5:0]
    return unit_ref.Trellis([g0, g1], 7, lambda s, b: (b << 6) | s, lambda s, b: ((b << 6) | s) >> 1)


def pattern(rate):
    period, keep0, keep1 = RATES[rate]
    flat = []
    for i in range(period):
        flat += [(keep0 >> i) & 1, (keep1 >> i) & 1]
    return flat


def channel(rng, coded, rate, ebn0_db):
    """BPSK of the kept coded bits, +1 for a 0, with AWGN, as floats."""
    kept = np.array(unit_ref.puncture(coded, pattern(rate)), dtype=np.float64)
    period, keep0, keep1 = RATES[rate]
    code_rate = period / (bin(keep0).count("1") + bin(keep1).count("1"))
    sigma = np.sqrt(1 / (2 * code_rate * 10 ** (ebn0_db / 10)))
    return (1 - 2 * kept) + rng.normal(0, sigma, len(kept)), sigma


def quantize(received, scale):
    return np.clip(np.round(received * scale), -31, 31).astype(np.int64)


def soft_words(values):
    values = list(values) + [0] * (-len(values) % 4)
    words = []
    for k in range(0, len(values), 4):
        words.append(sum((int(v) & 0x3F) << (8 * b) for b, v in enumerate(values[k:k + 4])))
    return words


def bits_from_words(words, count):
    return [(int(words[i // 32]) >> (i % 32)) & 1 for i in range(count)]


# =============================================================================
# The decoder of the document, written again with NumPy
# =============================================================================


def decode_exact(values, rate, steps, trunc=0, equal=0, g0=G0, g1=G1):
    """Integer decoder of sections 5.1 to 5.6 for one whole block."""
    period, keep0, keep1 = RATES[rate]
    states = np.arange(64)
    regs = np.stack([(states << 1) | b for b in (0, 1)], axis=1)           # {s', b}
    preds = np.stack([((states & 31) << 1) | b for b in (0, 1)], axis=1)
    par = np.vectorize(unit_ref.parity)
    c0, c1 = par(regs & g0), par(regs & g1)
    pm = np.zeros(64, np.int64) if equal else np.where(states == 0, 0, 3072)
    rows = np.zeros((steps, 64), np.int64)
    stream = iter(values)
    decoded = np.zeros(steps, np.int64)

    def best(metrics):
        b = 0
        for s in range(1, 64):
            if 1 <= (metrics[s] - metrics[b]) % 4096 <= 2047:
                b = s
        return b

    def traceback(start, state, down_to, keep_below):
        for t in range(start - 1, down_to - 1, -1):
            if t < keep_below:
                decoded[t] = state >> 5
            state = ((state & 31) << 1) | int(rows[t, state])

    for t in range(steps):
        phase = t % period
        y0 = int(next(stream)) if (keep0 >> phase) & 1 else 0
        y1 = int(next(stream)) if (keep1 >> phase) & 1 else 0
        cand = (pm[preds] + np.where(c0 == 1, -y0, y0) + np.where(c1 == 1, -y1, y1)) % 4096
        diff = (cand[:, 1] - cand[:, 0]) % 4096
        win = ((diff >= 1) & (diff <= 2047)).astype(np.int64)
        pm = cand[states, win]
        rows[t] = win
        now = t + 1
        if now >= DEPTH and (now - DEPTH) % SEGMENT == 0 and now < steps:
            traceback(now, best(pm), now - DEPTH, now - DEPTH + SEGMENT)
    segments = (steps - DEPTH - 1) // SEGMENT + 1 if steps > DEPTH else 0
    end = best(pm) if trunc else 0
    traceback(steps, end, SEGMENT * segments, steps)
    return decoded, end


# =============================================================================
# Jobs
# =============================================================================


def params(rate, steps, first, last, trunc=0, equal=0, s0=STATE_BASE, g0=G0, g1=G1):
    period, keep0, keep1 = RATES[rate]
    word0 = g0 | g1 << 8 | first << 16 | last << 17 | (0 if first else 1) << 18 | trunc << 19 | equal << 20
    return [word0, steps | s0 << 16, keep0 | keep1 << 8 | (period - 1) << 16, 0]


def run_block(banks, values, rate, steps, trunc, equal=0, cuts=(), out_base=0, s0=STATE_BASE, in_base=0, noise_jobs=None,
              expect_bits=None):
    """Decodes one block as a chain cut at the given steps, each job's output
    base moved on by the previous job's A; returns the block's bits read from
    the first base, the bank image and the result of every job."""
    words = soft_words(values)
    banks[IN_BANK, in_base:in_base + len(words)] = words
    banks[OUT_BANK, out_base:out_base + 300] = SENTINEL
    bounds = [0] + list(cuts) + [steps]
    period = RATES[rate][0]
    keep = pattern(rate)
    consumed = 0
    results = []
    base = out_base
    decided = 0
    for j in range(len(bounds) - 1):
        length = bounds[j + 1] - bounds[j]
        first, last = int(j == 0), int(j == len(bounds) - 2)
        # values taken by this job's steps
        need = 0
        for t in range(bounds[j], bounds[j + 1]):
            i = t % period
            need += keep[2 * i] + keep[2 * i + 1]
        start_word = consumed // 4
        offset = consumed % 4
        if offset:
            # the stream of a job starts at a word, so the job's values are
            # copied to a word boundary of their own
            part = soft_words(values[consumed:consumed + need])
            banks[COPY_BANK, :len(part)] = part
            in_desc = ak_job.desc(COPY_BANK, count=len(part) & 0x3FF)
        else:
            count = (need + 3) // 4
            in_desc = ak_job.desc(IN_BANK, base=in_base + start_word, count=count & 0x3FF)
        consumed += need
        out_desc = ak_job.desc(OUT_BANK, base=base, count=300)
        image, status, res = ak_job.run("vit", 1, [in_desc, out_desc],
                                        params(rate, length, first, last, trunc, equal, s0), banks)
        results.append((status, res))
        if status != 0:
            banks[:] = image
            return None, banks, results

        # Output layout of ak_vit.rst 4.3: c carried bits, then Nout new
        # bits; a job that is not last writes whole words only and keeps
        # the rest in state word 2
        carry = decided % 32
        filled = carry + res[0]
        advance = (res[1] >> 6) & 0x3FF
        if last:
            if advance != 0:
                fail(f"rate {rate} job {j}: last job gives A = {advance}, expected 0")
        else:
            if advance != filled // 32:
                fail(f"rate {rate} job {j}: A = {advance}, expected {filled // 32} (c {carry}, Nout {res[0]})")
            if image[OUT_BANK, base + filled // 32] != SENTINEL:
                fail(f"rate {rate} job {j}: partial word {base + filled // 32} written")
            if expect_bits is not None:
                left = filled % 32
                end = decided + res[0]
                want = sum(int(b) << i for i, b in enumerate(expect_bits[end - left:end]))
                if int(image[OUT_BANK, s0 + 2]) != want:
                    fail(f"rate {rate} job {j}: carried word {int(image[OUT_BANK, s0 + 2]):08x}, "
                         f"expected {want:08x}")
        banks[:] = image
        decided += res[0]
        base += advance
        if noise_jobs is not None:
            noise_jobs(banks)
    total = (decided + 31) // 32
    out_bits = bits_from_words(banks[OUT_BANK, out_base:out_base + total], decided)
    if decided % 32 and int(banks[OUT_BANK, out_base + total - 1]) >> (decided % 32):
        fail(f"rate {rate}: bits above the block end are not zero")
    if banks[OUT_BANK, out_base + total] != SENTINEL:
        fail(f"rate {rate}: word {out_base + total} after the block written")
    return np.array(out_bits), banks, results


# =============================================================================
# Checks
# =============================================================================


def check_noiseless(rng):
    tr = trellis()
    for rate in RATES:
        for trunc in (0, 1):
            for equal in (0, 1):
                info = int(rng.integers(1, 1400 if rate == "1/2" else 2000))
                bits = list(rng.integers(0, 2, info)) + ([] if trunc else [0] * 6)
                coded, _ = tr.encode(bits)
                values = 31 * (1 - 2 * np.array(unit_ref.puncture(coded, pattern(rate))))
                banks = np.zeros((16, 1024), np.uint32)
                decoded, _, results = run_block(banks, values, rate, len(bits), trunc, equal)
                status, res = results[-1]
                if decoded is None or not np.array_equal(decoded, bits):
                    errors = "no output" if decoded is None else int(np.sum(decoded != bits))
                    fail(f"noiseless rate {rate} trunc {trunc} equal {equal} L={len(bits)}: {errors} "
                         f"bit errors, status {status}")
                    continue
                end_state = 0 if not trunc else int(sum(b << (5 - k) for k, b in enumerate(bits[-1:-7:-1])))
                want = [len(bits), end_state | (len(bits) & 0xFFFF) << 16]
                if res != want:
                    fail(f"noiseless rate {rate} trunc {trunc}: results {res}, expected {want}")


def check_exact(rng):
    """Noisy blocks at every rate, both end modes and both start modes,
    against the NumPy decoder of the document, bit for bit."""
    tr = trellis()
    for rate in RATES:
        trunc, equal = int(rng.integers(0, 2)), int(rng.integers(0, 2))
        info = int(rng.integers(40, 1400))
        bits = list(rng.integers(0, 2, info)) + ([] if trunc else [0] * 6)
        coded, _ = tr.encode(bits)
        received, _ = channel(rng, coded, rate, 2.0)
        values = quantize(received, float(rng.uniform(4, 40)))
        decoded, _, results = run_block(np.zeros((16, 1024), np.uint32), values, rate, len(bits), trunc, equal)
        expect, end = decode_exact(values, rate, len(bits), trunc, equal)
        if decoded is None or not np.array_equal(decoded, expect):
            count = "no output" if decoded is None else int(np.sum(decoded != expect))
            fail(f"exact rate {rate} trunc {trunc} equal {equal} L={len(bits)}: {count} bits differ ({results})")
        elif results[-1][1][1] & 0x3F != end:
            fail(f"exact rate {rate}: end state {results[-1][1][1] & 0x3F}, NumPy {end}")


def check_ber(rng, rate, ebn0_db, blocks, info):
    """Model against the floating-point Viterbi on the same unquantized
    channel values. Quantization and the sliding traceback may lose a
    little, never much."""
    tr = trellis()
    model_errors = 0
    float_errors = 0
    differ = 0
    total = 0
    for _ in range(blocks):
        bits = list(rng.integers(0, 2, info)) + [0] * 6
        coded, _ = tr.encode(bits)
        received, sigma = channel(rng, coded, rate, ebn0_db)
        scale = 8.0
        banks = np.zeros((16, 1024), np.uint32)
        decoded, _, results = run_block(banks, quantize(received, scale), rate, len(bits), 0)
        if decoded is None:
            fail(f"ber rate {rate}: job status {results}")
            return
        soft = unit_ref.depuncture(list(-received), pattern(rate), 2 * len(bits))
        reference = tr.decode(soft, len(bits), 0, 0)
        quantized = unit_ref.depuncture(list(-quantize(received, scale).astype(float)), pattern(rate), 2 * len(bits))
        same_input = tr.decode(quantized, len(bits), 0, 0)
        model_errors += int(np.sum(decoded[:info] != bits[:info]))
        float_errors += int(np.sum(reference[:info] != bits[:info]))
        differ += int(np.sum(decoded != same_input))
        total += info
    model_ber, float_ber = model_errors / total, float_errors / total
    print(f"vit_check: rate {rate} at {ebn0_db} dB: model BER {model_ber:.2e}, floating point {float_ber:.2e} "
          f"over {total} bits, {differ} bits differ from full traceback on the 6-bit inputs")
    if model_errors > 2 * float_errors + 20:
        fail(f"ber rate {rate} at {ebn0_db} dB: model {model_errors} errors, floating point {float_errors}")
    if differ > float_errors + 10:
        fail(f"ber rate {rate} at {ebn0_db} dB: {differ} bits differ from the full-traceback decoder")


def check_chain(rng):
    """A block cut into jobs, with another block's chain between them,
    decodes as the unbroken block into the same words; the state area
    header and carried word are checked."""
    tr = trellis()
    for rate in ("1/2", "3/4"):
        info = int(rng.integers(300, 1200))
        bits = list(rng.integers(0, 2, info)) + [0] * 6
        coded, _ = tr.encode(bits)
        received, _ = channel(rng, coded, rate, 2.0)
        values = quantize(received, 8.0)
        steps = len(bits)
        whole, _, _ = run_block(np.zeros((16, 1024), np.uint32), values, rate, steps, 0)
        cuts = sorted(set(int(c) for c in rng.integers(1, steps, int(rng.integers(1, 5)))))

        # another group's chain, different state offset and output window
        other_bits = list(rng.integers(0, 2, 200))
        other_coded, _ = trellis(0x6D, 0x4F).encode(other_bits)
        other_values = 31 * (1 - 2 * np.array(other_coded))

        def noise(banks):
            words = soft_words(other_values)
            banks[8, :len(words)] = words
            image, status, _ = ak_job.run("vit", 1, [ak_job.desc(8, count=len(words)),
                                                     ak_job.desc(9, count=100)],
                                          params("1/2", 200, 1, 0, s0=600, g0=0x6D, g1=0x4F), banks)
            banks[:] = image

        banks = np.zeros((16, 1024), np.uint32)
        pieces, banks, results = run_block(banks, values, rate, steps, 0, cuts=cuts, noise_jobs=noise,
                                           expect_bits=whole)
        if pieces is None or whole is None or not np.array_equal(pieces, whole):
            fail(f"chain rate {rate} cut at {cuts}: output differs from the unbroken block ({results})")
            continue
        # state area of the last job before the end
        header = int(banks[OUT_BANK, STATE_BASE])
        tau = int(banks[OUT_BANK, STATE_BASE + 1])
        kept = header & 0x7F
        if header >> 16 != MARKER or tau != cuts[-1] or not (0 <= kept < DEPTH):
            fail(f"chain rate {rate}: state header {header:08x} step {tau}, expected step {cuts[-1]}")
        u_end = 0 if tau < DEPTH else SEGMENT * ((tau - DEPTH + SEGMENT) // SEGMENT)
        if kept != tau - u_end or ((header >> 8) & 7) != tau % RATES[rate][0]:
            fail(f"chain rate {rate}: U {kept} or phase {(header >> 8) & 7} wrong at step {tau}")


def check_refused():
    banks = np.zeros((16, 1024), np.uint32)
    banks[IN_BANK] = 0x1F1F1F1F
    base = params("1/2", 100, 1, 1)
    good_in = ak_job.desc(IN_BANK, count=64)
    good_out = ak_job.desc(OUT_BANK, count=8)
    image, status, res = ak_job.run("vit", 1, [good_in, good_out], base, banks)
    if status != 0 or res[0] != 100:
        fail(f"refused: the reference job itself gives {status} {res}")

    def with_param(word, value):
        p = list(base)
        p[word] = value
        return p

    cases = {
        "op 2": (2, [good_in, good_out], base),
        "slot 2 named": (1, [good_in, good_out, ak_job.desc(8)], base),
        "output not named": (1, [good_in], base),
        "input written": (1, [ak_job.desc(IN_BANK, count=64, direction=1), good_out], base),
        "input strided": (1, [ak_job.desc(IN_BANK, count=64, mode=1, step=1), good_out], base),
        "G0 zero": (1, [good_in, good_out], with_param(0, base[0] & ~0x7F)),
        "G1 zero": (1, [good_in, good_out], with_param(0, base[0] & ~0x7F00)),
        "pattern empty": (1, [good_in, good_out], with_param(2, 0x0002)),
        "L zero": (1, [good_in, good_out], with_param(1, 0)),
        "FIRST and CONT": (1, [good_in, good_out], with_param(0, base[0] | 1 << 18)),
        "neither FIRST nor CONT": (1, [good_in, good_out], with_param(0, base[0] & ~(1 << 16))),
        "state area past the bank": (1, [good_in, good_out],
                                     params("1/2", 100, 1, 0, s0=1024 - STATE_WORDS + 1)),
        "state area over the output": (1, [good_in, ak_job.desc(OUT_BANK, base=STATE_BASE - 50, count=60)],
                                       params("1/2", 100, 1, 0)),
        "state area outside lo..hi": (1, [good_in, ak_job.desc(OUT_BANK, count=8,
                                                                hi=STATE_BASE + STATE_WORDS - 2)],
                                      params("1/2", 100, 1, 0)),
        "output words above N1": (1, [good_in, ak_job.desc(OUT_BANK, count=3)], base),
        "no state to restore": (1, [good_in, good_out], params("1/2", 100, 0, 1)),
        "input runs out": (1, [ak_job.desc(IN_BANK, count=10), good_out], base),
    }
    for name, (op, descs, p) in cases.items():
        image, status, res = ak_job.run("vit", op, descs, p, banks)
        if status != 4 or res != [0, 0]:
            fail(f"refused {name}: status {status} results {res}, expected 4")
        elif name != "input runs out" and not np.array_equal(image, banks):
            fail(f"refused {name}: the bank image changed")

    # a first job that is not last needs six steps
    for steps, want in ((5, 4), (6, 0)):
        image, status, res = ak_job.run("vit", 1, [good_in, ak_job.desc(OUT_BANK, count=300)],
                                        params("1/2", steps, 1, 0), banks)
        if status != want:
            fail(f"first job of {steps} steps gives {status}, expected {want}")
        elif want == 4 and (res != [0, 0] or not np.array_equal(image, banks)):
            fail(f"refused first job of {steps} steps: results {res} or bank image changed")

    # restored U must be the save's value for tau_start, tau_start - u_end (section 4.3)
    out = ak_job.desc(OUT_BANK, count=300)
    long_in = ak_job.desc(IN_BANK, count=256)
    for steps in (20, 103, 104, 119, 120, 203, 455):
        image, status, res = ak_job.run("vit", 1, [long_in, out], params("1/2", steps, 1, 0), banks)
        header = int(image[OUT_BANK, STATE_BASE])
        tau = int(image[OUT_BANK, STATE_BASE + 1])
        saved = tau if tau < DEPTH else DEPTH - SEGMENT + (tau - DEPTH + SEGMENT) % SEGMENT
        if status != 0 or header >> 16 != MARKER or header & 0x7F != saved or tau != steps:
            fail(f"save after {steps} steps: status {status}, header {header:08x}, step {tau}")
            continue
        for kept in sorted({saved, saved - 16, saved - 8, saved - 1, saved + 1, saved + 16} & set(range(128))):
            tampered = image.copy()
            tampered[OUT_BANK, STATE_BASE] = (header & ~0x7F) | kept
            after, status, res = ak_job.run("vit", 1, [good_in, out], params("1/2", 40, 0, 0), tampered)
            want = 0 if kept == saved else 4
            if status != want:
                fail(f"restore of U {kept} at step {tau} gives {status}, expected {want}")
            elif want == 4 and (res != [0, 0] or not np.array_equal(after, tampered)):
                fail(f"refused restore of U {kept} at step {tau}: results {res} or bank image changed")

    # restored path metrics: refused when max - min of signed (PM[s] - PM[0]) mod 4096 passes 768
    image, status, res = ak_job.run("vit", 1, [good_in, out], params("1/2", 100, 1, 0), banks)
    for base_pm, low, high in ((0, 0, 768), (0, 0, 769), (4000, -400, 368), (4000, -400, 369),
                               (100, -768, 0), (100, -769, 0), (2047, 0, 2047), (10, 1500, 1500)):
        metrics = [(base_pm + low) % 4096, (base_pm + high) % 4096] * 32
        metrics[0] = base_pm
        packed = 0
        for s, value in enumerate(metrics):
            packed |= value << (12 * s)
        tampered = image.copy()
        for w in range(24):
            tampered[OUT_BANK, STATE_BASE + 20 + w] = (packed >> (32 * w)) & 0xFFFFFFFF
        offsets = [((m - base_pm) % 4096) - (4096 if (m - base_pm) % 4096 >= 2048 else 0) for m in metrics]
        want = 4 if max(offsets) - min(offsets) > 768 else 0
        after, status, res = ak_job.run("vit", 1, [good_in, out], params("1/2", 40, 0, 0), tampered)
        if status != want:
            fail(f"restore of metrics {base_pm}{low:+}/{high:+} gives {status}, expected {want}")
        elif want == 4 and (res != [0, 0] or not np.array_equal(after, tampered)):
            fail(f"refused restore of metrics {base_pm}{low:+}/{high:+}: results {res} or bank image changed")

    # an output window that leaves lo..hi is a bounds fault
    image, status, res = ak_job.run("vit", 1, [good_in, ak_job.desc(OUT_BANK, base=2, count=8, hi=3)], base, banks)
    if status != 2:
        fail(f"bounds: output outside lo..hi gives {status}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default="amber")
    parser.add_argument("--blocks", type=int, default=6)
    parser.add_argument("--ber", nargs=2, action="append", metavar=("RATE", "EBN0_DB"),
                        help="BER comparison at a rate and Eb/N0, repeatable (default 1/2 at 2.5 dB)")
    args = parser.parse_args()
    rng = np.random.default_rng(zlib.crc32(args.seed.encode()))
    args.ber = [(rate, float(db)) for rate, db in (args.ber or [("1/2", "2.5")])]

    check_refused()
    check_noiseless(rng)
    check_chain(rng)
    check_exact(rng)
    for rate, ebn0_db in args.ber:
        check_ber(rng, rate, ebn0_db, args.blocks, 1000)
    print(f"vit_check: {failures} failure(s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
