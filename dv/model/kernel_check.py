#!/usr/bin/env python3
# =============================================================================
# kernel_check.py : model DOT, CORR, VMUL, lane sums and MATVEC against NumPy
# =============================================================================

# The NumPy side works on whole vectors in float64, which is exact for these
# sizes, and rounds with np.round (half to even).

import ctypes
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
LIBRARY = ROOT / "build" / "model" / "libak_model.so"
BANK_BASE = 0x80000
SEED_NAME = "kernel_mix"
SEEDS = {"kernel_mix": 7301}

failures = 0


def check(ok, what):
    global failures
    if not ok:
        print(f"FAIL {what}")
        failures += 1


# -----------------------------------------------------------------------------
# Model access
# -----------------------------------------------------------------------------

lib = None


def descriptor(base, count, bank, direction, mode=0, step=0, lo=0, hi=1023):
    word0 = (base & 0x3FF) | (step & 0x7FF) << 10 | (count & 0x7FF) << 21
    word1 = lo | hi << 10 | bank << 20 | mode << 24 | direction << 27
    return word0, word1


def load(bank, base, values):
    for index, value in enumerate(values):
        word = (int(value.real) & 0xFFFF) | (int(value.imag) & 0xFFFF) << 16
        lib.ak_model_load_word(BANK_BASE + 0x1000 * bank + 4 * (base + index), word)


def read(bank, base, count):
    out = []
    for index in range(count):
        word = lib.ak_model_read_word(BANK_BASE + 0x1000 * bank + 4 * (base + index))
        re = word & 0xFFFF
        im = word >> 16
        out.append(complex(re - 65536 if re >= 32768 else re, im - 65536 if im >= 32768 else im))
    return np.array(out)


def unpack(word):
    re = word & 0xFFFF
    im = (word >> 16) & 0xFFFF
    return complex(re - 65536 if re >= 32768 else re, im - 65536 if im >= 32768 else im)


def run(op, descs, param0, param1=0, unit=0):
    words = []
    for d in descs + [(0, 0)] * (4 - len(descs)):
        words += list(d)
    desc = (ctypes.c_uint32 * 8)(*words)
    param = (ctypes.c_uint32 * 4)(param0, param1, 0, 0)
    result = (ctypes.c_uint32 * 2)()
    status = lib.ak_model_run_job(unit, op, (1 << len(descs)) - 1, desc, param, result)
    return status, result[0], result[1]


def rounded(values, shift):
    scaled = values / 2.0 ** shift
    out = np.round(scaled.real) + 1j * np.round(scaled.imag)
    return np.clip(out.real, -32768, 32767) + 1j * np.clip(out.imag, -32768, 32767)


def random_vector(rng, count, peak):
    return rng.integers(-peak, peak + 1, count) + 1j * rng.integers(-peak, peak + 1, count)


def reverse_bits(value, width):
    return int(format(value, f"0{width}b")[::-1], 2)


def reverse_digits(value, digits):
    out = 0
    for _ in range(digits):
        out = out << 2 | value & 3
        value >>= 2
    return out


# Lane sums of ak_cmac.rst 5.8 from the element values in stream order: the
# A operand of element e is floored by the align shift of lane e mod 4, the
# products of each group are summed exactly, then rounded and clamped once
def lane_sums(a, b, group, align, conj, shift):
    lanes = np.arange(len(a)) % 4
    scale = np.array([2.0 ** align[m] for m in lanes])
    a_aligned = np.floor(a.real / scale) + 1j * np.floor(a.imag / scale)
    products = a_aligned * (np.conj(b[:len(a)]) if conj else b[:len(a)])
    sums = products.reshape(-1, group).sum(axis=1)
    events = 0
    for part in (sums.real, sums.imag):
        scaled = np.round(part / 2.0 ** shift)
        events += int(np.sum(scaled > 32767) + np.sum(scaled < -32768))
    return rounded(sums, shift), events


def check_lane_sums(rng):
    for unit in (0, 1):
        # linear streams, both group sizes, partial beats, every conj and a
        # random alignment including the largest shift
        for group, count in ((2, 2), (2, 6), (2, 38), (4, 4), (4, 12), (4, 60), (2, 1024), (4, 1024)):
            for conj in (0, 1):
                a = random_vector(rng, count, 32767)
                b_count = min(count + 3, 1024)
                b = random_vector(rng, b_count, 32767)
                align = [int(v) for v in rng.integers(0, 16, 4)]
                if count == 38:
                    align = [15, 0, 15, 0]
                shift = int(rng.integers(14, 19))
                base_a = 0 if count == 1024 else 17
                load(12, base_a, a)
                load(13, 0, b)
                param1 = align[0] | align[1] << 4 | align[2] << 8 | align[3] << 12
                status, r0, r1 = run(4, [descriptor(base_a, count, 12, 0), descriptor(0, b_count, 13, 0),
                                         descriptor(5, count // group, 14, 1)],
                                     shift | conj << 5 | (group // 2) << 6, param1, unit)
                expected, events = lane_sums(a, b, group, align, conj, shift)
                what = f"lane sums unit {unit} G {group} count {count} conj {conj}"
                check(status == (3 if events else 0) and r0 == 0 and (r1 & 0xFFFF) == events,
                      f"{what}: status {status} results {r0:08x} {r1:08x}, expected {events} events")
                check(np.array_equal(read(14, 5, count // group), expected), f"{what}: output words")

        # saturation at shifts 0 and 31: four products of -32768 * -32768 per
        # component sum far past 16 bits, and a shift of 31 leaves 0 or -1
        a = np.full(8, -32768 - 32768j)
        load(12, 0, a)
        load(13, 0, a)
        for shift in (0, 30, 31):
            status, r0, r1 = run(4, [descriptor(0, 8, 12, 0), descriptor(0, 8, 13, 0), descriptor(0, 2, 14, 1)],
                                 shift | 2 << 6, 0, unit)
            expected, events = lane_sums(a, a, 4, [0, 0, 0, 0], 0, shift)
            check(status == (3 if events else 0) and (r1 & 0xFFFF) == events and
                  np.array_equal(read(14, 0, 2), expected),
                  f"lane sums unit {unit} saturation at shift {shift}: status {status} count {r1 & 0xFFFF}, "
                  f"expected {events}")

        # antenna combining of 256 bins (ak_cmac.rst 5.8 table): two antennas
        # 256 words apart read bit-reversed over 9 bits, four antennas read
        # digit-reversed over 5 digits, D reversed back to natural bin order
        bins = 256
        for group in (2, 4):
            spectra = random_vector(rng, group * bins, 12000)
            weights = random_vector(rng, group * bins, 12000)
            load(12, 0, spectra)
            load(13, 0, weights)
            if group == 2:
                a_desc = descriptor(0, 512, 12, 0, mode=4, step=9)
                b_desc = descriptor(0, 512, 13, 0, mode=4, step=9)
                d_desc = descriptor(256, 256, 14, 1, mode=4, step=8)
            else:
                a_desc = descriptor(0, 0, 12, 0, mode=5, step=5)
                b_desc = descriptor(0, 0, 13, 0, mode=5, step=5)
                d_desc = descriptor(0, 256, 14, 1, mode=5, step=4)
            status, _, _ = run(4, [a_desc, b_desc, d_desc], 1 << 5 | 16 | (group // 2) << 6, 0, unit)
            per_antenna = spectra.reshape(group, bins) * np.conj(weights.reshape(group, bins))
            expected = rounded(per_antenna.sum(axis=0), 16)
            base_d = 256 if group == 2 else 0
            check(status in (0, 3) and np.array_equal(read(14, base_d, bins), expected),
                  f"lane sums unit {unit} combining of {group} antennas in natural bin order")
        check(reverse_bits(1, 9) == 256 and reverse_digits(1, 5) == 256, "reversal helpers")

    # refused settings (ak_cmac.rst 3.4)
    for name, descs, param0 in (
            ("sum 3", [descriptor(0, 8, 12, 0), descriptor(0, 8, 13, 0), descriptor(0, 2, 14, 1)], 3 << 6),
            ("G 2 with |A| odd", [descriptor(0, 7, 12, 0), descriptor(0, 8, 13, 0), descriptor(0, 3, 14, 1)], 1 << 6),
            ("G 4 with |A| not a multiple of 4", [descriptor(0, 6, 12, 0), descriptor(0, 8, 13, 0),
                                                  descriptor(0, 1, 14, 1)], 2 << 6),
            ("G 2 with |D| = |A|", [descriptor(0, 8, 12, 0), descriptor(0, 8, 13, 0), descriptor(0, 8, 14, 1)],
             1 << 6),
            ("G 4 with |D| = |A| / 2", [descriptor(0, 8, 12, 0), descriptor(0, 8, 13, 0),
                                        descriptor(0, 4, 14, 1)], 2 << 6),
            ("G 2 with B shorter than A", [descriptor(0, 8, 12, 0), descriptor(0, 6, 13, 0),
                                           descriptor(0, 4, 14, 1)], 1 << 6)):
        status, r0, r1 = run(4, descs, param0)
        check(status == 4 and r0 == 0 and r1 == 0, f"lane sums: {name} is refused")

    # a plain VMUL ignores parameter word 1
    a = random_vector(rng, 8, 32767)
    load(12, 0, a)
    load(13, 0, a)
    status, _, _ = run(4, [descriptor(0, 8, 12, 0), descriptor(0, 8, 13, 0), descriptor(0, 8, 14, 1)], 15,
                       0xFFFF)
    check(status in (0, 3) and np.array_equal(read(14, 0, 8), rounded(a * a, 15)),
          "plain VMUL ignores the align fields")


# -----------------------------------------------------------------------------
# Kernels
# -----------------------------------------------------------------------------

def main():
    global lib
    if not LIBRARY.exists():
        print(f"kernel_check: {LIBRARY} not built", file=sys.stderr)
        return 2
    lib = ctypes.CDLL(str(LIBRARY))
    lib.ak_model_read_word.restype = ctypes.c_uint32
    rng = np.random.default_rng(SEEDS[SEED_NAME])

    for count in (1, 4, 7, 64, 301):
        for conj in (0, 1):
            a = random_vector(rng, count, 32767)
            b = random_vector(rng, count, 32767)
            load(0, 100, a)
            load(1, 5, b)

            # DOT
            shift = 18
            status, r0, r1 = run(2, [descriptor(100, count, 0, 0), descriptor(5, count, 1, 0)], shift | conj << 5)
            expected = rounded(np.sum(a * (np.conj(b) if conj else b)), shift)
            check(status in (0, 3) and unpack(r0) == expected, f"DOT count {count} conj {conj}")

            # VMUL
            shift = 15
            status, _, r1 = run(4, [descriptor(100, count, 0, 0), descriptor(5, count, 1, 0),
                                    descriptor(200, count, 2, 1)], shift | conj << 5)
            expected = rounded(a * (np.conj(b) if conj else b), shift)
            check(status in (0, 3) and np.array_equal(read(2, 200, count), expected),
                  f"VMUL count {count} conj {conj}")
            saturated = np.sum(np.abs(((a * (np.conj(b) if conj else b)) / 2.0 ** shift).real) > 32767.5)
            check((r1 & 0xFFFF) == 0 or saturated or status == 3, f"VMUL saturation count {count}")

    # CORR over 20 lags of 13 taps
    a = random_vector(rng, 64, 20000)
    taps = random_vector(rng, 13, 20000)
    load(3, 10, a)
    load(4, 0, taps)
    for conj in (0, 1):
        status, _, _ = run(3, [descriptor(10, 13, 3, 0), descriptor(0, 13, 4, 0), descriptor(0, 20, 5, 1)],
                           17 | conj << 5)
        t = np.conj(taps) if conj else taps
        expected = rounded(np.array([np.sum(a[n:n + 13] * t) for n in range(20)]), 17)
        check(status in (0, 3) and np.array_equal(read(5, 0, 20), expected), f"CORR conj {conj}")

    # MATVEC 3 x 4 over 9 vectors
    matrix = random_vector(rng, 16, 20000)
    vectors = random_vector(rng, 36, 20000)
    load(6, 0, matrix)
    load(7, 0, vectors)
    status, _, _ = run(5, [descriptor(0, 36, 7, 0), descriptor(0, 16, 6, 0), descriptor(0, 36, 8, 1)],
                       16 | 2 << 8 | 3 << 10)
    m = matrix.reshape(4, 4)[:3, :4]
    expected = np.zeros(36, dtype=complex)
    for v in range(9):
        expected[4 * v:4 * v + 3] = rounded(m @ vectors[4 * v:4 * v + 4], 16)
    check(status in (0, 3) and np.array_equal(read(8, 0, 36), expected), "MATVEC 3 x 4")

    # saturation is counted and reported
    a = np.full(8, 32767 + 32767j)
    load(9, 0, a)
    status, r0, r1 = run(2, [descriptor(0, 8, 9, 0), descriptor(0, 8, 9, 0)], 0)
    check(status == 3 and (r1 & 0xFFFF) == 1 and unpack(r0) == 32767j, "DOT output saturation")

    # |a|^2 summed over 512 words passes 2^39 after 64 beats, so beats 65 to
    # 128 each clamp the real accumulator, and the output clamps once more
    a = np.full(512, 32767 + 32767j)
    load(10, 0, a)
    status, r0, r1 = run(2, [descriptor(0, 512, 10, 0), descriptor(0, 512, 10, 0)], 1 << 5)
    check(status == 3 and (r1 & 0xFFFF) == 65 and unpack(r0) == 32767, "DOT accumulator saturation")

    # a bounds fault gives status 2 and zero results
    status, r0, r1 = run(2, [descriptor(1020, 8, 9, 0), descriptor(0, 8, 9, 0)], 0)
    check(status == 2 and r0 == 0 and r1 == 0, "DOT past the bank end is a bounds fault")

    # configuration check (ak_cmac.rst 3.4): refused jobs complete with
    # status 4, zero results and no write
    before = [lib.ak_model_read_word(0x80000 + 0x1000 * 11 + 4 * k) for k in range(16)]
    cases = [
        ("undefined op", 9, [descriptor(0, 8, 9, 0)], 0),
        ("DOT with B shorter than A", 2, [descriptor(0, 8, 9, 0), descriptor(0, 7, 10, 0)], 0),
        ("VMUL with D longer than A", 4, [descriptor(0, 8, 9, 0), descriptor(0, 8, 10, 0),
                                          descriptor(0, 9, 11, 1)], 0),
        ("MATVEC with B of 15 words", 5, [descriptor(0, 8, 9, 0), descriptor(0, 15, 10, 0),
                                          descriptor(0, 8, 11, 1)], 0),
        ("CORR with A strided", 3, [descriptor(0, 8, 9, 0, mode=1, step=1), descriptor(0, 8, 10, 0),
                                    descriptor(0, 4, 11, 1)], 0),
        ("FFT of 64 with A of 16 words", 1, [descriptor(0, 16, 9, 0, mode=6, step=3 | 64),
                                             descriptor(0, 64, 10, 1, mode=6, step=3)], 1),
        ("FFT with A base not a multiple of N", 1, [descriptor(16, 64, 9, 0, mode=6, step=3 | 64),
                                                    descriptor(0, 64, 10, 1, mode=6, step=3)], 1),
        ("FFT with D named", 1, [descriptor(0, 64, 9, 0, mode=6, step=3 | 64),
                                 descriptor(0, 64, 10, 1, mode=6, step=3), descriptor(0, 64, 11, 1)], 1),
        ("VMUL with D read", 4, [descriptor(0, 8, 9, 0), descriptor(0, 8, 10, 0), descriptor(0, 8, 11, 0)], 0),
    ]
    for name, op, descs, param in cases:
        status, r0, r1 = run(op, descs, param)
        check(status == 4 and r0 == 0 and r1 == 0, f"{name} is refused")
    after = [lib.ak_model_read_word(0x80000 + 0x1000 * 11 + 4 * k) for k in range(16)]
    check(before == after, "refused jobs write nothing")
    status, _, _ = run(1, [descriptor(0, 64, 9, 0, mode=6, step=3 | 64), descriptor(0, 64, 10, 1, mode=6, step=3)], 1)
    check(status in (0, 3), "FFT of 64 with the stage-0 steps is taken")

    check_lane_sums(rng)

    print(f"kernel_check: {failures} failure(s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
