#!/usr/bin/env python3
# =============================================================================
# vit_model.py : ak_vit job model from the unit datasheet
# =============================================================================
"""Bit-exact model of one ak_vit job, written from doc/units/ak_vit.rst.

decode_job() takes a job's fields and a bank image and returns the status,
the result words and the words the job writes.
"""

import numpy as np

NUM_STATE = 64
PM_MOD = 4096
PM_HALF = 2048
PENALTY = 3072
SEG = 8
PASS = 16
DECIDE = 104
STATE_WORDS = 236
MARKER = 0x7E11
RESTORE_SPREAD = 768
MIN_SAVE_LEN = 6
MAX_UNDEC = 103

CST_DONE, CST_ABORTED, CST_BOUNDS, CST_SATURATED, CST_ERROR = 0, 1, 2, 3, 4

PATTERNS = {
    "1/2": (1, 0x01, 0x01),
    "2/3": (2, 0x03, 0x01),
    "3/4": (3, 0x03, 0x05),
    "5/6": (5, 0x0B, 0x15),
}


def parity(x):
    return bin(x).count("1") & 1


def soft_value(byte):
    v = byte & 0x3F
    return v - 64 if v & 0x20 else v


def labels(g0, g1):
    """Coded bits (c0, c1) of the branch from {s[4:0], b} into s."""
    lab = np.zeros((NUM_STATE, 2, 2), dtype=np.int64)
    for s in range(NUM_STATE):
        for b in range(2):
            r = (s << 1) | b
            lab[s, b, 0] = parity(r & g0)
            lab[s, b, 1] = parity(r & g1)
    return lab


def greater(a, b):
    d = (a - b) % PM_MOD
    return 1 <= d <= PM_HALF - 1


def best_state(pm):
    best = 0
    for s in range(1, NUM_STATE):
        if greater(int(pm[s]), int(pm[best])):
            best = s
    return best


class Params:
    def __init__(self, param):
        p0, p1, p2 = param[0], param[1], param[2]
        self.g0 = p0 & 0x7F
        self.g1 = (p0 >> 8) & 0x7F
        self.first = (p0 >> 16) & 1
        self.last = (p0 >> 17) & 1
        self.cont = (p0 >> 18) & 1
        self.trunc = (p0 >> 19) & 1
        self.equal = (p0 >> 20) & 1
        self.length = p1 & 0xFFF
        self.state_off = (p1 >> 16) & 0x3FF
        self.keep0 = p2 & 0xFF
        self.keep1 = (p2 >> 8) & 0xFF
        self.period = ((p2 >> 16) & 7) + 1


def make_param(g0, g1, first, last, cont, trunc, equal, length, state_off, pattern):
    period, keep0, keep1 = pattern
    p0 = g0 | (g1 << 8) | (first << 16) | (last << 17) | (cont << 18) | (trunc << 19) | (equal << 20)
    p1 = length | (state_off << 16)
    p2 = keep0 | (keep1 << 8) | ((period - 1) << 16)
    return [p0, p1, p2, 0]


def full(count):
    return 1024 if count == 0 else count


def out_bits(e, last):
    if last:
        return e
    return PASS * ((e - (DECIDE - PASS)) // PASS) if e >= DECIDE else 0


class Desc:
    def __init__(self, bank, base, count, lo=0, hi=1023, dir_write=0, mode=0):
        self.bank, self.base, self.count = bank, base, count
        self.lo, self.hi, self.dir, self.mode = lo, hi, dir_write, mode


def row_words(row):
    lo = 0
    hi = 0
    for s in range(32):
        lo |= int(row[s]) << s
        hi |= int(row[s + 32]) << s
    return lo, hi


def words_row(lo, hi):
    return [(lo >> s) & 1 for s in range(32)] + [(hi >> s) & 1 for s in range(32)]


def words_written(carry, nout, last):
    """Output words of a job: a job that is not last keeps its partial word."""
    if last:
        return (carry + nout + 31) // 32
    return (carry + nout) // 32


def decode_job(op, desc_valid, d0, d1, param, bank_read):
    """Return (status, result0, result1, writes) for one job.

    bank_read(bank, word) reads the bank image before the job. writes is a
    list of (bank, word, value) in no particular order.
    """
    p = Params(param)
    n1 = full(d1.count)
    chained = not (p.first and p.last)

    def refused():
        return CST_ERROR, 0, 0, []

    bad = (op != 1 or not (desc_valid & 1) or not (desc_valid & 2) or (desc_valid & 0xC)
           or d0.dir != 0 or d0.mode != 0 or p.g0 == 0 or p.g1 == 0
           or ((p.keep0 | p.keep1) & ((1 << p.period) - 1)) == 0 or p.length == 0
           or p.first == p.cont
           or (p.first and not p.last and p.length < MIN_SAVE_LEN))
    if chained and not bad:
        s_end = p.state_off + STATE_WORDS
        if (s_end > 1024 or p.state_off < d1.lo or s_end - 1 > d1.hi
                or (p.state_off < d1.base + n1 and d1.base < s_end)):
            bad = True
    if p.first and not bad:
        if words_written(0, out_bits(p.length, p.last), p.last) > n1:
            bad = True
    if bad:
        return refused()

    # Start or restore
    lab = labels(p.g0, p.g1)
    dec = []
    if p.first:
        pm = np.zeros(NUM_STATE, dtype=np.int64)
        if not p.equal:
            pm[1:] = PENALTY
        undec, phase, tau_start = 0, 0, 0
        carry, carried = 0, 0
    else:
        area = [bank_read(d1.bank, p.state_off + i) for i in range(STATE_WORDS)]
        head = area[0]
        undec = head & 0x7F
        phase = (head >> 8) & 7
        tau_start = area[1]
        # The header must hold the U that a save writes for its step count
        want = tau_start if tau_start < DECIDE else DECIDE - PASS + (tau_start - DECIDE + PASS) % PASS
        if (head >> 16) != MARKER or undec != want or phase >= p.period:
            return refused()
        carry = (tau_start - undec) % 32
        carried = area[2] & ((1 << carry) - 1)
        flat = 0
        for j in range(6):
            for m in range(4):
                flat |= area[4 * (5 + j) + m] << (128 * j + 32 * m)
        pm = np.array([(flat >> (12 * s)) & 0xFFF for s in range(NUM_STATE)], dtype=np.int64)
        offset = (pm - pm[0] + 2048) % 4096 - 2048
        if offset.max() - offset.min() > RESTORE_SPREAD:
            return refused()
        full_words = undec >> 3
        part = undec & 7
        rows = {}
        for i in range(full_words):
            w = full_words - 1 - i
            for r in range(SEG):
                beat = 11 + 4 * i + r // 2
                lane = 2 * (r % 2)
                rows[8 * w + r] = words_row(area[4 * beat + lane], area[4 * beat + lane + 1])
        for r in range(part):
            beat = 1 + r // 2
            lane = 2 * (r % 2)
            rows[8 * full_words + r] = words_row(area[4 * beat + lane], area[4 * beat + lane + 1])
        dec = [np.array(rows[t], dtype=np.int64) for t in range(undec)]
        if words_written(carry, out_bits(undec + p.length, p.last), p.last) > n1:
            return refused()

    # Soft values
    n0 = full(d0.count)
    values = []
    for e in range(n0):
        w = bank_read(d0.bank, d0.base + e)
        for k in range(4):
            values.append(soft_value((w >> (8 * k)) & 0xFF))

    # Decode
    e_rel = undec + p.length
    best = {}
    vi = 0
    src0 = np.array([((s & 31) << 1) for s in range(NUM_STATE)])
    src1 = src0 | 1
    for t in range(p.length):
        k0 = (p.keep0 >> phase) & 1
        k1 = (p.keep1 >> phase) & 1
        if vi + k0 + k1 > len(values):
            return CST_ERROR, 0, 0, []
        y0 = values[vi] if k0 else 0
        vi += k0
        y1 = values[vi] if k1 else 0
        vi += k1
        phase = 0 if phase == p.period - 1 else phase + 1
        bm = lambda c0, c1: (-y0 if c0 else y0) + (-y1 if c1 else y1)
        bmt = np.array([[bm(0, 0), bm(0, 1)], [bm(1, 0), bm(1, 1)]], dtype=np.int64)
        a0 = (pm[src0] + bmt[lab[:, 0, 0], lab[:, 0, 1]]) % PM_MOD
        a1 = (pm[src1] + bmt[lab[:, 1, 0], lab[:, 1, 1]]) % PM_MOD
        d = (a1 - a0) % PM_MOD
        win = (d >= 1) & (d <= PM_HALF - 1)
        pm = np.where(win, a1, a0)
        dec.append(win.astype(np.int64))
        r = undec + t + 1
        if r % 8 == 0:
            best[r // 8] = best_state(pm)
    best_end = best_state(pm)

    def trace(tau, sigma, t0, bits):
        for t in range(tau - 1, t0 - 1, -1):
            bits[t] = sigma >> 5
            sigma = ((sigma << 1) & 63) | int(dec[t][sigma])

    bits = {}
    nseg = 0
    while True:
        k = nseg
        tau_k = PASS * k + DECIDE
        ok = tau_k < e_rel if p.last else tau_k <= e_rel
        if not ok:
            break
        seg_bits = {}
        trace(tau_k, best[tau_k // 8], PASS * k, seg_bits)
        for t in range(PASS * k, PASS * k + PASS):
            bits[t] = seg_bits[t]
        nseg += 1
    if p.last:
        end_state = best_end if p.trunc else 0
        trace(e_rel, end_state, PASS * nseg, bits)
        nout = e_rel
    else:
        end_state = best_end
        nout = PASS * nseg
    # Output stream: carried bits, then this job's bits
    stream = [(carried >> i) & 1 for i in range(carry)] + [bits[i] for i in range(nout)]
    writes = []
    wout = words_written(carry, nout, p.last)
    for w in range(wout):
        v = 0
        for i in range(32):
            if 32 * w + i < len(stream):
                v |= stream[32 * w + i] << i
        writes.append((d1.bank, d1.base + w, v))
    carry_out = 0
    for i in range(32 * wout, len(stream)):
        carry_out |= stream[i] << (i - 32 * wout)

    tau_end = (tau_start + p.length) & 0xFFFFFFFF
    if not p.last:
        u_out = e_rel - nout
        area = [0] * STATE_WORDS
        area[0] = u_out | (phase << 8) | (MARKER << 16)
        area[1] = tau_end
        area[2] = carry_out
        part = e_rel & 7
        base_row = e_rel - part
        for r in range(part):
            lo, hi = row_words(dec[base_row + r])
            beat = 1 + r // 2
            lane = 2 * (r % 2)
            area[4 * beat + lane] = lo
            area[4 * beat + lane + 1] = hi
        flat = 0
        for s in range(NUM_STATE):
            flat |= int(pm[s]) << (12 * s)
        for j in range(6):
            for m in range(4):
                area[4 * (5 + j) + m] = (flat >> (128 * j + 32 * m)) & 0xFFFFFFFF
        top = e_rel >> 3
        for i in range(top - (nout >> 3)):
            w = top - 1 - i
            for r in range(SEG):
                lo, hi = row_words(dec[8 * w + r])
                beat = 11 + 4 * i + r // 2
                lane = 2 * (r % 2)
                area[4 * beat + lane] = lo
                area[4 * beat + lane + 1] = hi
        for i, v in enumerate(area):
            writes.append((d1.bank, p.state_off + i, v))

    result0 = nout
    advance = 0 if p.last else wout
    result1 = (end_state & 0x3F) | (advance << 6) | ((tau_end & 0xFFFF) << 16)
    return CST_DONE, result0, result1, writes


# -----------------------------------------------------------------------------
# Encoder and channel helpers for tests
# -----------------------------------------------------------------------------

def encode(bits, g0, g1):
    reg = 0
    out = []
    for u in bits:
        reg = ((reg >> 1) | (u << 6)) & 0x7F
        out.append((parity(reg & g0), parity(reg & g1)))
    return out


def puncture(pairs, pattern):
    period, keep0, keep1 = pattern
    out = []
    for t, (c0, c1) in enumerate(pairs):
        i = t % period
        if (keep0 >> i) & 1:
            out.append(c0)
        if (keep1 >> i) & 1:
            out.append(c1)
    return out


def quantize(llr, scale):
    q = np.clip(np.round(np.asarray(llr) * scale), -32, 31).astype(np.int64)
    return [int(v) for v in q]


def pack_soft(values):
    words = []
    for i in range(0, len(values), 4):
        w = 0
        for k, v in enumerate(values[i:i + 4]):
            w |= (v & 0xFF) << (8 * k)
        words.append(w)
    return words
