#!/usr/bin/env python3
# =============================================================================
# bit_ref.py : bit-serial NumPy reference of the bit accelerator jobs
# =============================================================================

import zlib

import numpy as np
from scipy import signal

OP_DEINT_RC = 0x01
OP_DEINT_TAB = 0x02
OP_DESCRAMBLE = 0x03
OP_CRC = 0x04
OP_PACK = 0x05
OP_UNPACK = 0x06

CST_DONE = 0
CST_ABORTED = 1
CST_BOUNDS = 2
CST_ERROR = 4

SLOT_IN = 0
SLOT_OUT = 1
SLOT_TAB = 2

SLOTS = {
    OP_DEINT_RC: (SLOT_IN, SLOT_OUT),
    OP_DEINT_TAB: (SLOT_IN, SLOT_OUT, SLOT_TAB),
    OP_DESCRAMBLE: (SLOT_IN, SLOT_OUT),
    OP_CRC: (SLOT_IN,),
    OP_PACK: (SLOT_IN, SLOT_OUT),
    OP_UNPACK: (SLOT_IN, SLOT_OUT),
}

MAX_LLR = 2048
BUFFER_ROWS = 128


def ceil_div(a, b):
    return -(-a // b)


# -----------------------------------------------------------------------------
# Stream formats
# -----------------------------------------------------------------------------


def words_to_llrs(words, count):
    out = np.zeros(count, dtype=np.int64)
    for i in range(count):
        raw = (int(words[i // 4]) >> (8 * (i % 4))) & 0x3F
        out[i] = raw - 64 if raw & 0x20 else raw
    return out


def llrs_to_words(llrs, nwords):
    words = [0] * nwords
    for i, value in enumerate(llrs):
        words[i // 4] |= (int(value) & 0xFF) << (8 * (i % 4))
    return words


def words_to_bits(words, count):
    return np.array([(int(words[i // 32]) >> (i % 32)) & 1 for i in range(count)], dtype=np.int64)


def bits_to_words(bits, nwords):
    words = [0] * nwords
    for i, bit in enumerate(bits):
        words[i // 32] |= int(bit) << (i % 32)
    return words


def table_entries(words, count):
    return [(int(words[j // 2]) >> (16 * (j % 2))) & 0xFFFF for j in range(count)]


# -----------------------------------------------------------------------------
# Operations
# -----------------------------------------------------------------------------


def deint_rc(llrs, rows, cols, esize):
    out = np.zeros(rows * cols * esize, dtype=np.int64)
    for r in range(rows):
        for c in range(cols):
            for e in range(esize):
                out[(r * cols + c) * esize + e] = llrs[(c * rows + r) * esize + e]
    return out


def deint_tab(llrs, table, count):
    out = np.zeros(count, dtype=np.int64)
    misses = 0
    for j in range(count):
        if table[j] < count:
            out[j] = llrs[table[j]]
        else:
            misses += 1
    return out, misses


def lfsr_degree(poly):
    return poly.bit_length()


def lfsr_sequence(poly, seed, length):
    degree = lfsr_degree(poly)
    taps = [k for k in range(1, 33) if (poly >> (k - 1)) & 1]
    seq = [(seed >> i) & 1 for i in range(degree)]
    while len(seq) < length:
        i = len(seq)
        bit = 0
        for k in taps:
            bit ^= seq[i - k]
        seq.append(bit)
    return seq[:length]


def descramble(bits, poly, seed, recover):
    degree = lfsr_degree(poly)
    n = len(bits)
    if recover:
        seed = sum(int(bits[i]) << i for i in range(degree))
    seed &= (1 << degree) - 1
    seq = lfsr_sequence(poly, seed, n + degree)
    out = [int(bits[i]) ^ seq[i] for i in range(n)]
    following = sum(seq[n + i] << i for i in range(degree))
    return out, seed, following


def reflect(value, width):
    return int(format(value, f"0{width}b")[::-1], 2)


def crc(bits, n, width, poly, init, refin, refout, xorout):
    mask = (1 << width) - 1
    poly &= mask
    reg = init & mask
    if refin:
        order = list(range(n))
    else:
        order = [8 * (i // 8) + 7 - (i % 8) for i in range(n)]
    for index in order:
        feedback = ((reg >> (width - 1)) & 1) ^ int(bits[index])
        reg = (reg << 1) & mask
        if feedback:
            reg ^= poly
    value = (reflect(reg, width) if refout else reg) ^ (xorout & mask)
    received = sum(int(bits[n + i]) << i for i in range(width))
    return value, int(received == value)


def pack(words, count, select):
    bits = [(int(words[i // 4]) >> (8 * (i % 4) + select)) & 1 for i in range(count)]
    return bits_to_words(bits, ceil_div(count, 32))


def unpack(words, count, magnitude):
    bits = words_to_bits(words, count)
    llrs = [-magnitude if b else magnitude for b in bits]
    return llrs_to_words(llrs, ceil_div(count, 4))


# -----------------------------------------------------------------------------
# Job: checks, output words and completion
# -----------------------------------------------------------------------------


def job_counts(op, param):
    """Return (parameter fault, {slot: words}) for a defined op."""
    p0 = param[0]
    if op == OP_DEINT_RC:
        rows, cols, esize = p0 & 0x7FF, (p0 >> 11) & 0x7FF, 1 << ((p0 >> 22) & 3)
        total = rows * cols * esize
        bad = rows == 0 or cols == 0 or total > MAX_LLR or ceil_div(rows * esize, 16) * cols > BUFFER_ROWS
        return bad, {SLOT_IN: ceil_div(total, 4), SLOT_OUT: ceil_div(total, 4)}
    if op == OP_DEINT_TAB:
        total = p0 & 0xFFF
        bad = total == 0 or total > MAX_LLR
        return bad, {SLOT_IN: ceil_div(total, 4), SLOT_OUT: ceil_div(total, 4), SLOT_TAB: ceil_div(total, 2)}
    n = p0 & 0xFFFF
    if op == OP_DESCRAMBLE:
        recover = (p0 >> 16) & 1
        poly = param[1]
        bad = n == 0 or n > 32768 or poly == 0 or (recover and n < lfsr_degree(poly))
        return bad, {SLOT_IN: ceil_div(n, 32), SLOT_OUT: ceil_div(n, 32)}
    if op == OP_CRC:
        width, refin = (p0 >> 16) & 0x3F, (p0 >> 22) & 1
        bad = n == 0 or n > 32768 or width == 0 or width > 32 or (not refin and n % 8)
        return bad, {SLOT_IN: ceil_div(n + width, 32)}
    if op == OP_PACK:
        return n == 0 or n > 4096, {SLOT_IN: ceil_div(n, 4), SLOT_OUT: ceil_div(n, 32)}
    return n == 0 or n > 4096, {SLOT_IN: ceil_div(n, 32), SLOT_OUT: ceil_div(n, 4)}


def check(op, desc_valid, desc_dir, desc_count, param):
    """Failed-check mask of section 3.2; desc_count uses 0 for 1,024."""
    if op not in SLOTS:
        return 1
    mask = 0
    used = SLOTS[op]
    if any((slot in used) != bool(desc_valid[slot]) for slot in range(4)):
        mask |= 2
    for slot in used:
        if desc_valid[slot] and desc_dir[slot] != (1 if slot == SLOT_OUT else 0):
            mask |= 4
    bad, counts = job_counts(op, param)
    for slot in used:
        count = desc_count[slot] or 1024
        if desc_valid[slot] and count != counts[slot]:
            mask |= 8
    if bad:
        mask |= 16
    return mask


def run(op, param, in_words, tab_words=None):
    """Output words and the two result words of a job that passes its checks."""
    p0 = param[0]
    if op == OP_DEINT_RC:
        rows, cols, esize = p0 & 0x7FF, (p0 >> 11) & 0x7FF, 1 << ((p0 >> 22) & 3)
        total = rows * cols * esize
        out = deint_rc(words_to_llrs(in_words, total), rows, cols, esize)
        return llrs_to_words(out, ceil_div(total, 4)), (0, 0)
    if op == OP_DEINT_TAB:
        total = p0 & 0xFFF
        table = table_entries(tab_words, total)
        out, misses = deint_tab(words_to_llrs(in_words, total), table, total)
        return llrs_to_words(out, ceil_div(total, 4)), (misses, 0)
    n = p0 & 0xFFFF
    if op == OP_DESCRAMBLE:
        out, seed, following = descramble(words_to_bits(in_words, n), param[1], param[2], (p0 >> 16) & 1)
        return bits_to_words(out, ceil_div(n, 32)), (seed, following)
    if op == OP_CRC:
        width = (p0 >> 16) & 0x3F
        value, match = crc(words_to_bits(in_words, n + width), n, width, param[1], param[2],
                           (p0 >> 22) & 1, (p0 >> 23) & 1, param[3])
        return [], (value, match)
    if op == OP_PACK:
        return pack(in_words, n, (p0 >> 16) & 7), (0, 0)
    return unpack(in_words, n, (p0 >> 16) & 0x1F), (0, 0)


# -----------------------------------------------------------------------------
# Self-check against textbook values
# -----------------------------------------------------------------------------


def _self_check():
    message = b"123456789"
    bits = []
    for byte in message:
        bits += [(byte >> i) & 1 for i in range(8)]
    value, _ = crc(bits + [0] * 32, 72, 32, 0x04C11DB7, 0xFFFFFFFF, 1, 1, 0xFFFFFFFF)
    assert value == 0xCBF43926, hex(value)
    value, _ = crc(bits + [0] * 16, 72, 16, 0x1021, 0xFFFF, 0, 0, 0)
    assert value == 0x29B1, hex(value)
    value, _ = crc(bits + [0] * 24, 72, 24, 0x864CFB, 0xB704CE, 0, 0, 0)
    assert value == 0x21CF02, hex(value)
    # x^7 + x^4 + 1 repeats after 127 bits
    seq = lfsr_sequence(0x48, 0x7F, 300)
    assert seq[:127] == seq[127:254]

    rng = np.random.default_rng(7)

    # CRC-32 against zlib on random messages
    for length in (1, 5, 64, 113):
        data = bytes(rng.integers(0, 256, length, dtype=np.uint8))
        bits = [(byte >> i) & 1 for byte in data for i in range(8)]
        value, _ = crc(bits + [0] * 32, 8 * length, 32, 0x04C11DB7, 0xFFFFFFFF, 1, 1, 0xFFFFFFFF)
        assert value == zlib.crc32(data), (length, hex(value))

    # Row-column deinterleaver against a NumPy transpose
    for rows, cols, esize in ((75, 16, 1), (3, 7, 2), (1, 9, 8), (13, 1, 4)):
        llrs = rng.integers(-32, 32, rows * cols * esize)
        expect = llrs.reshape(cols, rows, esize).transpose(1, 0, 2).reshape(-1)
        assert np.array_equal(deint_rc(llrs, rows, cols, esize), expect)

    # LFSR against SciPy's maximum-length sequences, whose taps t give s[n + L] =
    # s[n] ^ s[n + t], so tap distances L and L - t here
    for degree in (3, 5, 7, 9, 15, 17, 23, 31, 32):
        taps = _MLS_TAPS[degree]
        reference, _ = signal.max_len_seq(degree, length=600, taps=taps)
        poly = 1 << (degree - 1)
        for t in taps:
            poly |= 1 << (degree - t - 1)
        seed = sum(int(reference[i]) << i for i in range(degree))
        assert lfsr_sequence(poly, seed, 600) == [int(b) for b in reference], degree


# Feedback taps of SciPy's maximum-length sequences, passed explicitly
_MLS_TAPS = {3: [2], 5: [3], 7: [6], 9: [5], 15: [14], 17: [14], 23: [18], 31: [28],
             32: [31, 30, 10]}


if __name__ == "__main__":
    _self_check()
    print("bit_ref self-check passed")
