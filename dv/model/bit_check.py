#!/usr/bin/env python3
# =============================================================================
# bit_check.py : model BIT jobs against bitwise NumPy references
# =============================================================================

import argparse
import sys
import zlib

import numpy as np

import ak_job
import unit_ref

IN_BANK, OUT_BANK, TAB_BANK = 2, 3, 4
OPS = {"deint_rc": 1, "deint_tab": 2, "descramble": 3, "crc": 4, "pack": 5, "unpack": 6}

failures = 0


def fail(text):
    global failures
    failures += 1
    print("FAIL", text)


def ceil_div(a, b):
    return -(-a // b)


# =============================================================================
# Stream formats
# =============================================================================


def llr_words(llrs):
    data = np.zeros(ceil_div(len(llrs), 4) * 4, np.int64)
    data[:len(llrs)] = np.asarray(llrs) & 0xFF
    return (data.reshape(-1, 4) << np.array([0, 8, 16, 24])).sum(axis=1).astype(np.uint32)


def words_llr(words, count):
    data = np.asarray(words, np.int64)
    raw = ((data[:, None] >> np.array([0, 8, 16, 24])) & 0xFF).reshape(-1)[:count]
    return raw


def bit_words(bits):
    return np.array(unit_ref.words_of([int(b) for b in bits]), np.uint32)


def words_bit(words, count):
    return np.array(unit_ref.bits_of(words)[:count])


def run(op, banks, descs, params):
    return ak_job.run("bit", OPS[op], descs, params, banks)


def slot(bank, count, direction=0):
    return ak_job.desc(bank, count=count & 0x3FF, direction=direction)


# =============================================================================
# Deinterleaving
# =============================================================================


def check_deint_rc(rng):
    for _ in range(6):
        size_log = int(rng.integers(0, 4))
        size = 1 << size_log
        while True:
            rows, cols = int(rng.integers(1, 80)), int(rng.integers(1, 40))
            if rows * cols * size <= 2048 and ceil_div(rows * size, 16) * cols <= 128:
                break
        n = rows * cols * size
        llrs = rng.integers(-32, 32, n)
        banks = np.zeros((16, 1024), np.uint32)
        words = llr_words(llrs)
        words |= np.uint32(0xC0C0C0C0) & rng.integers(0, 2 ** 32, len(words), dtype=np.uint32)
        banks[IN_BANK, :len(words)] = words
        # column-major elements in, row-major out
        expect = llrs.reshape(cols, rows, size).transpose(1, 0, 2).reshape(-1)
        image, status, results = run("deint_rc", banks, [slot(IN_BANK, len(words)), slot(OUT_BANK, len(words), 1)],
                                     [rows | cols << 11 | size_log << 22])
        got = words_llr(image[OUT_BANK, :len(words)], len(words) * 4)
        want = np.zeros(len(words) * 4, np.int64)
        want[:n] = expect & 0xFF
        if status != 0 or results != [0, 0] or not np.array_equal(got, want):
            fail(f"deint_rc R={rows} C={cols} E={size}: status {status} results {results}, "
                 f"{int(np.sum(got != want))} bytes differ")


def check_deint_tab(rng):
    n = int(rng.integers(1, 2049))
    llrs = rng.integers(-32, 32, n)
    table = rng.permutation(n)
    table[rng.integers(0, n, 5)] = rng.integers(n, 65536, 5)
    banks = np.zeros((16, 1024), np.uint32)
    words = llr_words(llrs)
    banks[IN_BANK, :len(words)] = words
    halves = np.zeros(ceil_div(n, 2) * 2, np.int64)
    halves[:n] = table
    tab_words = (halves[0::2] | halves[1::2] << 16).astype(np.uint32)
    banks[TAB_BANK, :len(tab_words)] = tab_words
    image, status, results = run("deint_tab", banks, [slot(IN_BANK, len(words)), slot(OUT_BANK, len(words), 1),
                                                      slot(TAB_BANK, len(tab_words))], [n])
    want = np.zeros(len(words) * 4, np.int64)
    inside = table < n
    want[:n][inside] = llrs[table[inside]] & 0xFF
    got = words_llr(image[OUT_BANK, :len(words)], len(words) * 4)
    if status != 0 or results != [int(np.sum(~inside)), 0] or not np.array_equal(got, want):
        fail(f"deint_tab N={n}: status {status} results {results}, {int(np.sum(got != want))} bytes differ")


# =============================================================================
# Descrambler, LFSR in a register
# =============================================================================


def lfsr_register(poly, seed_bits, count):
    """Sequence from a shift register whose bit j holds s[i - 1 - j]."""
    degree = poly.bit_length()
    out = list(seed_bits[:degree])
    reg = 0
    for j in range(degree):
        reg |= seed_bits[degree - 1 - j] << j
    while len(out) < count:
        new = unit_ref.parity(reg & poly)
        out.append(new)
        reg = ((reg << 1) | new) & ((1 << degree) - 1)
    return out


def check_descramble(rng):
    for poly in (0x48, 0x60, 0x80000057, int(rng.integers(1, 2 ** 32))):
        degree = poly.bit_length()
        n = int(rng.integers(max(degree, 1), 4000))
        seed = int(rng.integers(1, 2 ** 32)) & ((1 << degree) - 1)
        seed_bits = [(seed >> i) & 1 for i in range(degree)]
        sequence = lfsr_register(poly, seed_bits, n + degree)
        plain = list(rng.integers(0, 2, n))
        plain[:degree] = [0] * degree
        scrambled = [p ^ s for p, s in zip(plain, sequence)]
        banks = np.zeros((16, 1024), np.uint32)
        words = bit_words(scrambled)
        banks[IN_BANK, :len(words)] = words
        next_seed = sum(b << i for i, b in enumerate(sequence[n:n + degree]))
        for recover in (0, 1):
            image, status, results = run("descramble", banks, [slot(IN_BANK, len(words)),
                                                               slot(OUT_BANK, len(words), 1)],
                                         [n | recover << 16, poly, 0 if recover else seed | (~0 << degree) & 0xFFFFFFFF])
            got = words_bit(image[OUT_BANK, :len(words)], len(words) * 32)
            want = np.zeros(len(words) * 32, np.int64)
            want[:n] = plain
            if status != 0 or not np.array_equal(got, want) or results != [seed, next_seed]:
                fail(f"descramble poly {poly:#x} n={n} recover {recover}: status {status} results "
                     f"{[hex(r) for r in results]}, expected {seed:#x} {next_seed:#x}, "
                     f"{int(np.sum(got != want))} bits differ")


# =============================================================================
# CRC against bit-serial division and the catalogue
# =============================================================================


def reflect(value, width):
    return int(f"{value:0{width}b}"[::-1], 2)


def crc_job(banks, message_bits, width, poly, init, xorout, refin, refout, received):
    n = len(message_bits)
    stream = list(message_bits) + [(received >> i) & 1 for i in range(width)]
    words = bit_words(stream)
    banks[IN_BANK, :len(words)] = words
    return run("crc", banks, [slot(IN_BANK, ceil_div(n + width, 32))],
               [n | width << 16 | refin << 22 | refout << 23, poly, init, xorout])


def byte_bits(data):
    return [(byte >> k) & 1 for byte in data for k in range(8)]


def check_crc(rng):
    banks = np.zeros((16, 1024), np.uint32)
    text = b"123456789"
    catalogue = [
        ("CRC-32", 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, 1, 0xCBF43926),
        ("CRC-16/CCITT-FALSE", 16, 0x1021, 0xFFFF, 0, 0, 0, 0x29B1),
        ("CRC-24/OPENPGP", 24, 0x864CFB, 0xB704CE, 0, 0, 0, 0x21CF02),
        ("CRC-8", 8, 0x07, 0, 0, 0, 0, 0xF4),
    ]
    for name, width, poly, init, xorout, refin, refout, check in catalogue:
        _, status, results = crc_job(banks, byte_bits(text), width, poly, init, xorout, refin, refout, check)
        if status != 0 or results != [check, 1]:
            fail(f"crc {name} of '123456789': status {status} results {[hex(r) for r in results]}, "
                 f"catalogue {check:#x}")

    # CRC-32 of random messages against zlib
    for _ in range(4):
        data = bytes(rng.integers(0, 256, int(rng.integers(1, 3000)), dtype=np.uint8))
        check = zlib.crc32(data)
        received = check ^ (1 << int(rng.integers(0, 32))) if rng.integers(0, 2) else check
        _, status, results = crc_job(banks, byte_bits(data), 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, 1, received)
        if status != 0 or results != [check, int(received == check)]:
            fail(f"crc-32 of {len(data)} bytes: results {[hex(r) for r in results]}, zlib {check:#x}")

    # any width, bit-serial division of the document's register
    for _ in range(12):
        width = int(rng.integers(1, 33))
        refin, refout = int(rng.integers(0, 2)), int(rng.integers(0, 2))
        n = int(rng.integers(1, 4000))
        if not refin:
            n = max(8, n - n % 8)
        bits = list(rng.integers(0, 2, n))
        poly, init, xorout = (int(rng.integers(0, 2 ** 32)) for _ in range(3))
        fed = bits if refin else [b for m in range(0, n, 8) for b in bits[m:m + 8][::-1]]
        reg = unit_ref.crc_bitwise(fed, poly, width, init)
        mask = (1 << width) - 1
        crc = ((reflect(reg, width) if refout else reg) ^ xorout) & mask
        _, status, results = crc_job(banks, bits, width, poly, init, xorout, refin, refout, crc)
        if status != 0 or results != [crc, 1]:
            fail(f"crc w={width} refin {refin} refout {refout} n={n}: results {[hex(r) for r in results]}, "
                 f"bitwise {crc:#x}")


# =============================================================================
# Packing
# =============================================================================


def check_pack(rng):
    banks = np.zeros((16, 1024), np.uint32)
    n = int(rng.integers(1, 4097))
    select = int(rng.integers(0, 8))
    data = rng.integers(0, 256, ceil_div(n, 4) * 4)
    words = llr_words(data)
    banks[IN_BANK, :len(words)] = words
    out_words = ceil_div(n, 32)
    image, status, _ = run("pack", banks, [slot(IN_BANK, len(words)), slot(OUT_BANK, out_words, 1)],
                           [n | select << 16])
    want = np.zeros(out_words * 32, np.int64)
    want[:n] = (data[:n] >> select) & 1
    if status != 0 or not np.array_equal(words_bit(image[OUT_BANK, :out_words], out_words * 32), want):
        fail(f"pack n={n} s={select}: status {status}")

    magnitude = int(rng.integers(0, 32))
    bits = rng.integers(0, 2, n)
    words = bit_words(bits)
    banks[IN_BANK, :len(words)] = words
    out_words = ceil_div(n, 4)
    image, status, _ = run("unpack", banks, [slot(IN_BANK, len(words)), slot(OUT_BANK, out_words, 1)],
                           [n | magnitude << 16])
    want = np.zeros(out_words * 4, np.int64)
    want[:n] = np.where(bits == 1, -magnitude, magnitude) & 0xFF
    if status != 0 or not np.array_equal(words_llr(image[OUT_BANK, :out_words], out_words * 4), want):
        fail(f"unpack n={n} M={magnitude}: status {status}")


# =============================================================================
# Refused jobs
# =============================================================================


def check_refused():
    banks = np.zeros((16, 1024), np.uint32)
    banks[IN_BANK] = np.arange(1024)
    good = [slot(IN_BANK, 25), slot(OUT_BANK, 25, 1)]
    cases = [
        ("op 0", 0, good, [100], 0x01),
        ("op 7", 7, good, [100], 0x01),
        ("table named on DEINT_RC", 1, good + [slot(TAB_BANK, 50)], [10 | 10 << 11], 0x02),
        ("OUT read", 1, [slot(IN_BANK, 25), slot(OUT_BANK, 25)], [10 | 10 << 11], 0x04),
        ("IN count", 1, [slot(IN_BANK, 24), slot(OUT_BANK, 25, 1)], [10 | 10 << 11], 0x08),
        ("R zero", 1, good, [10 << 11], 0x10 | 0x08),
        ("buffer rows", 1, [slot(IN_BANK, 277), slot(OUT_BANK, 277, 1)], [17 | 65 << 11], 0x10),
        ("N above 2048 in DEINT_TAB", 2, [slot(IN_BANK, 513), slot(OUT_BANK, 513, 1), slot(TAB_BANK, 1025)],
         [2050], 0x10 | 0x08),
        ("zero polynomial", 3, [slot(IN_BANK, 4), slot(OUT_BANK, 4, 1)], [100, 0, 1], 0x10),
        ("recover shorter than L", 3, [slot(IN_BANK, 1), slot(OUT_BANK, 1, 1)], [5 | 1 << 16, 0x48, 0], 0x10),
        ("CRC width 33", 4, [slot(IN_BANK, 5)], [100 | 33 << 16 | 1 << 22], 0x10),
        ("CRC refin 0 with n odd", 4, [slot(IN_BANK, 5)], [99 | 32 << 16], 0x10),
        ("CRC with OUT", 4, [slot(IN_BANK, 4), slot(OUT_BANK, 1, 1)], [96 | 32 << 16 | 1 << 22], 0x02),
        ("PACK n above 4096", 5, [slot(IN_BANK, 1025), slot(OUT_BANK, 129, 1)], [4100], 0x10 | 0x08),
        ("UNPACK n zero", 6, [slot(IN_BANK, 1), slot(OUT_BANK, 1, 1)], [0], 0x10 | 0x08),
    ]
    for name, op, descs, params, bits in cases:
        image, status, results = ak_job.run("bit", op, descs, params, banks)
        if status != 4 or results != [bits, 0] or not np.array_equal(image, banks):
            fail(f"refused {name}: status {status} results {[hex(r) for r in results]}, expected 4 with {bits:#x}")

    image, status, results = ak_job.run("bit", 5, [ak_job.desc(IN_BANK, count=25, hi=10), slot(OUT_BANK, 4, 1)],
                                        [100], banks)
    if status != 2 or results != [0, 0]:
        fail(f"bounds: read window inside the stream gives {status} {results}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default="amber")
    args = parser.parse_args()
    rng = np.random.default_rng(zlib.crc32(args.seed.encode()))
    check_refused()
    check_deint_rc(rng)
    check_deint_tab(rng)
    check_descramble(rng)
    check_crc(rng)
    check_pack(rng)
    print(f"bit_check: {failures} failure(s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
