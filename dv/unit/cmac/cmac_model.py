# =============================================================================
# cmac_model.py : bit-exact NumPy model of the ak_cmac jobs
# =============================================================================

import numpy as np

# =============================================================================
# Constants
# =============================================================================

TW_FRAC = 14
TW_ONE = 1 << TW_FRAC
TW_SIZE = 1024
GUARD_BITS = 3

OP_FFT = 0x01
OP_DOT = 0x02
OP_CORR = 0x03
OP_VMUL = 0x04
OP_MATVEC = 0x05

SUM_NONE = 0
SUM_PAIR = 1
SUM_QUAD = 2
ALIGN_BITS = 4

AM_LINEAR = 0
AM_BITREV = 4
AM_DIGITREV = 5

CST_DONE = 0
CST_ABORTED = 1
CST_BOUNDS = 2
CST_SATURATED = 3
CST_ERROR = 4

# =============================================================================
# Helpers
# =============================================================================


def twiddle_table():
    r = np.arange(TW_SIZE // 4)
    angle = 2.0 * np.pi * r / TW_SIZE
    cos = np.round(TW_ONE * np.cos(angle)).astype(np.int64)
    sin = np.round(TW_ONE * np.sin(angle)).astype(np.int64)
    return cos, sin


TW_COS, TW_SIN = twiddle_table()


def twiddle(index, inverse):
    """Twiddle W_1024^index (conjugate when inverse) as (re, im) in Q2.14."""
    index = np.asarray(index, dtype=np.int64) & (TW_SIZE - 1)
    quadrant = index >> 8
    c = TW_COS[index & 0xFF]
    s = TW_SIN[index & 0xFF]
    re = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c, -s, -c], s)
    im = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [-s, -c, s], c)
    if inverse:
        im = -im
    return re, im


def headroom(values):
    """Redundant sign bits of 16-bit values, minimum over the array."""
    v = np.asarray(values, dtype=np.int64).ravel()
    if v.size == 0:
        return 15
    mag = np.where(v < 0, -v - 1, v)
    top = int(mag.max())
    return 15 - top.bit_length()


def round_shift(y, k):
    """Convergent rounding of y / 2^k, k >= 1."""
    y = np.asarray(y, dtype=np.int64)
    q = y >> k
    rem = y & ((1 << k) - 1)
    half = 1 << (k - 1)
    up = (rem > half) | ((rem == half) & ((q & 1) == 1))
    return q + up.astype(np.int64)


def saturate(y, width):
    lo = -(1 << (width - 1))
    hi = (1 << (width - 1)) - 1
    y = np.asarray(y, dtype=np.int64)
    sat = (y < lo) | (y > hi)
    return np.clip(y, lo, hi), sat


def digit_reverse(off, digits):
    out = np.zeros_like(off)
    for d in range(digits):
        out |= ((off >> (2 * d)) & 3) << (2 * (digits - 1 - d))
    return out


def fft_stage_address(beat, lane, digits, position, reverse):
    """Word offset of AM_FFT beat and lane (operand digit inserted at position)."""
    beat = np.asarray(beat, dtype=np.int64)
    low = beat & ((1 << (2 * position)) - 1)
    high = beat >> (2 * position)
    off = (high << (2 * (position + 1))) | (lane << (2 * position)) | low
    if reverse:
        off = digit_reverse(off, digits)
    return off


# =============================================================================
# FFT
# =============================================================================


class FftResult:
    def __init__(self):
        self.data = None
        self.exponent = 0
        self.sat_count = 0
        self.final_headroom = 0
        self.out_slot = 0
        self.status = CST_DONE


def fft_banks(bank_a, bank_b, inverse=False, scan=True, h_in=0):
    """Run the documented FFT on two (N, 2) arrays in place; bank_a holds the input."""
    n = len(bank_a)
    digits = {16: 2, 64: 3, 256: 4, 1024: 5}[n]
    banks = [bank_a, bank_b]
    res = FftResult()
    head = headroom(bank_a) if scan else h_in
    beats = np.arange(n // 4)
    sat_count = 0

    for stage in range(digits):
        src = banks[stage & 1]
        dst = banks[(stage + 1) & 1]
        span = 1 << (2 * stage)
        j = beats & (span - 1)
        shift = TW_FRAC + GUARD_BITS - head

        # Twiddle multiply
        z = []
        for lane in range(4):
            rd = fft_stage_address(beats, lane, digits, stage, stage == 0)
            xr = src[rd, 0]
            xi = src[rd, 1]
            wr, wi = twiddle((lane * j * (4 ** (4 - stage))) % TW_SIZE, inverse)
            z.append((xr * wr - xi * wi, xr * wi + xi * wr))

        # Radix-4 sums
        s02 = (z[0][0] + z[2][0], z[0][1] + z[2][1])
        d02 = (z[0][0] - z[2][0], z[0][1] - z[2][1])
        s13 = (z[1][0] + z[3][0], z[1][1] + z[3][1])
        d13 = (z[1][0] - z[3][0], z[1][1] - z[3][1])
        y0 = (s02[0] + s13[0], s02[1] + s13[1])
        y2 = (s02[0] - s13[0], s02[1] - s13[1])
        ya = (d02[0] + d13[1], d02[1] - d13[0])
        yb = (d02[0] - d13[1], d02[1] + d13[0])
        y1, y3 = (yb, ya) if inverse else (ya, yb)

        # Round, saturate and write
        out = []
        for y in (y0, y1, y2, y3):
            re, sr = saturate(round_shift(y[0], shift), 16)
            im, si = saturate(round_shift(y[1], shift), 16)
            sat_count += int(sr.sum() + si.sum())
            out.append((re, im))
        for lane in range(4):
            wr_addr = fft_stage_address(beats, lane, digits, stage, False)
            dst[wr_addr, 0] = out[lane][0]
            dst[wr_addr, 1] = out[lane][1]

        res.exponent += GUARD_BITS - head
        head = headroom(dst)

    res.out_slot = digits & 1
    res.data = banks[res.out_slot]
    res.final_headroom = head
    res.sat_count = min(sat_count, 0xFFFF)
    res.status = CST_SATURATED if sat_count else CST_DONE
    return res


# =============================================================================
# Vector jobs
# =============================================================================


def cmul(a, b, conj):
    ar, ai = a[..., 0], a[..., 1]
    br, bi = b[..., 0], b[..., 1]
    if conj:
        return ar * br + ai * bi, ai * br - ar * bi
    return ar * br - ai * bi, ar * bi + ai * br


class Counter:
    def __init__(self):
        self.events = 0

    def sat16(self, y, shift):
        v, s = saturate(round_shift(y, shift) if shift else np.asarray(y, dtype=np.int64), 16)
        self.events += int(np.sum(s))
        return v

    def acc40(self, acc, value):
        v, s = saturate(acc + value, 40)
        self.events += int(np.sum(s))
        return v


def linear(bank, base, count):
    return bank[base:base + count]


def bit_reverse(value, width):
    out = 0
    for b in range(width):
        out |= ((value >> b) & 1) << (width - 1 - b)
    return out


def element_address(desc, e):
    """Bank address of element e in linear, bit-reversed and digit-reversed modes."""
    mode = desc.get("mode", AM_LINEAR)
    base = desc["base"]
    if mode == AM_BITREV:
        width = desc["step"] & 0xF
        low = e & ((1 << width) - 1)
        return base + (e - low) + bit_reverse(low, width)
    if mode == AM_DIGITREV:
        digits = desc["step"] & 0x7
        low = e & ((1 << (2 * digits)) - 1)
        return base + (e - low) + int(digit_reverse(np.int64(low), digits))
    if mode == AM_LINEAR:
        return base + e
    raise ValueError("address mode %d not modelled" % mode)


def gather(banks, desc, count):
    addr = [element_address(desc, e) for e in range(count)]
    return banks[desc["bank"], addr], addr


def vmul_sum(banks, desc, param0, param1, counter):
    """VMUL with products summed over groups of G lanes (unit document 5.6).
    Returns False for a refused configuration, leaving the banks alone."""
    field = (param0 >> 6) & 3
    if field not in (SUM_PAIR, SUM_QUAD):
        return False
    group = 2 if field == SUM_PAIR else 4
    a, b, d = desc[0], desc[1], desc[2]
    n = full_count(a["count"])
    if full_count(b["count"]) < n or n % group or full_count(d["count"]) != n // group:
        return False
    shift = param0 & 0x1F
    conj = bool(param0 & 0x20)
    va, _ = gather(banks, a, n)
    vb, _ = gather(banks, b, n)
    align = np.array([(param1 >> (ALIGN_BITS * (e % 4))) & 0xF for e in range(n)])
    va = np.stack([va[:, 0] >> align, va[:, 1] >> align], axis=1)
    zr, zi = cmul(va, vb, conj)
    sr = zr.reshape(-1, group).sum(axis=1)
    si = zi.reshape(-1, group).sum(axis=1)
    out_r = counter.sat16(sr, shift)
    out_i = counter.sat16(si, shift)
    for k in range(n // group):
        addr = element_address(d, k)
        banks[d["bank"], addr, 0] = out_r[k]
        banks[d["bank"], addr, 1] = out_i[k]
    return True


def beat_sums(z_re, z_im):
    n = len(z_re)
    beats = (n + 3) // 4
    pad = beats * 4 - n
    zr = np.concatenate([z_re, np.zeros(pad, dtype=np.int64)]).reshape(beats, 4).sum(axis=1)
    zi = np.concatenate([z_im, np.zeros(pad, dtype=np.int64)]).reshape(beats, 4).sum(axis=1)
    return zr, zi


def accumulate(counter, zr, zi):
    acc_r = 0
    acc_i = 0
    for t in range(len(zr)):
        acc_r = int(counter.acc40(acc_r, int(zr[t])))
        acc_i = int(counter.acc40(acc_i, int(zi[t])))
    return acc_r, acc_i


def full_count(count):
    return 1024 if count == 0 else count


def run_job(banks, op, desc, param0, param1=0):
    """Run one job on banks (16, 1024, 2). desc: dict slot -> descriptor dict.
    Returns (status, result0, result1)."""
    counter = Counter()
    shift = param0 & 0x1F
    conj = bool(param0 & 0x20)

    if op == OP_VMUL and (param0 >> 6) & 3:
        if not vmul_sum(banks, desc, param0, param1, counter):
            return CST_ERROR, 0, 0
        events = min(counter.events, 0xFFFF)
        return (CST_SATURATED if counter.events else CST_DONE), 0, events

    if op == OP_FFT:
        n = 16 << (2 * (param0 & 3))
        a, b = desc[0], desc[1]
        bank_a = banks[a["bank"], a["base"]:a["base"] + n]
        bank_b = banks[b["bank"], b["base"]:b["base"] + n]
        res = fft_banks(bank_a, bank_b, bool(param0 & 4), bool(param0 & 8), (param0 >> 4) & 15)
        r1 = res.sat_count | (res.final_headroom << 16) | (res.out_slot << 20)
        return res.status, res.exponent & 0xFFFFFFFF, r1

    if op in (OP_DOT, OP_VMUL):
        a, b = desc[0], desc[1]
        n = full_count(a["count"])
        va = linear(banks[a["bank"]], a["base"], n)
        vb = linear(banks[b["bank"]], b["base"], n)
        zr, zi = cmul(va, vb, conj)
        if op == OP_DOT:
            sr, si = beat_sums(zr, zi)
            acc_r, acc_i = accumulate(counter, sr, si)
            out_r = int(counter.sat16(acc_r, shift))
            out_i = int(counter.sat16(acc_i, shift))
            r0 = (out_r & 0xFFFF) | ((out_i & 0xFFFF) << 16)
        else:
            d = desc[2]
            out = banks[d["bank"], d["base"]:d["base"] + n]
            out[:, 0] = counter.sat16(zr, shift)
            out[:, 1] = counter.sat16(zi, shift)
            r0 = 0
    elif op == OP_CORR:
        a, b, d = desc[0], desc[1], desc[2]
        taps = full_count(b["count"])
        lags = full_count(d["count"])
        vb = linear(banks[b["bank"]], b["base"], taps)
        out = banks[d["bank"], d["base"]:d["base"] + lags]
        for lag in range(lags):
            va = linear(banks[a["bank"]], a["base"] + lag, taps)
            zr, zi = cmul(va, vb, conj)
            sr, si = beat_sums(zr, zi)
            acc_r, acc_i = accumulate(counter, sr, si)
            out[lag, 0] = counter.sat16(acc_r, shift)
            out[lag, 1] = counter.sat16(acc_i, shift)
        r0 = 0
    elif op == OP_MATVEC:
        a, b, d = desc[0], desc[1], desc[2]
        rows = ((param0 >> 8) & 3) + 1
        cols = ((param0 >> 10) & 3) + 1
        mat = linear(banks[b["bank"]], b["base"], 16).reshape(4, 4, 2)
        n = full_count(a["count"])
        vectors = n // 4
        for v in range(vectors):
            x = banks[a["bank"], a["base"] + 4 * v:a["base"] + 4 * v + 4].copy()
            y = np.zeros((4, 2), dtype=np.int64)
            for r in range(rows):
                acc_r = 0
                acc_i = 0
                for c in range(cols):
                    pr, pi = cmul(mat[r, c], x[c], False)
                    acc_r = int(counter.acc40(acc_r, int(pr)))
                    acc_i = int(counter.acc40(acc_i, int(pi)))
                y[r, 0] = counter.sat16(acc_r, shift)
                y[r, 1] = counter.sat16(acc_i, shift)
            banks[d["bank"], d["base"] + 4 * v:d["base"] + 4 * v + 4] = y
        r0 = 0
    else:
        return CST_ERROR, 0, 0

    events = min(counter.events, 0xFFFF)
    status = CST_SATURATED if counter.events else CST_DONE
    return status, r0, events
