# =============================================================================
# calu_model.py : NumPy model of the ak_calu jobs
# =============================================================================

import math

import numpy as np

# =============================================================================
# Constants
# =============================================================================

OP_ADD = 0x01
OP_SUB = 0x02
OP_COPY = 0x03
OP_MAG2 = 0x04
OP_MAX = 0x05
OP_ROT = 0x06
OP_CORDIC = 0x07
OP_DEMAP = 0x08

CST_DONE = 0
CST_ABORTED = 1
CST_BOUNDS = 2
CST_SATURATED = 3
CST_ERROR = 4

# Descriptor set per op, bit 0 A, bit 1 B, bit 2 D
DESC_SET = {OP_ADD: 0b111, OP_SUB: 0b111, OP_COPY: 0b101, OP_MAG2: 0b101, OP_MAX: 0b001,
            OP_ROT: 0b101, OP_CORDIC: 0b101}

BITS_PER_SYMBOL = [1, 2, 4, 6, 8]
BITS_PER_AXIS = [1, 1, 2, 3, 4]

SINE = [int(round(32767 * math.sin(math.pi * (2 * i + 1) / 1024))) for i in range(256)]
ALPHA = [int(round(2**21 * math.atan(2.0**-i) / math.pi)) for i in range(16)]
KINV = int(round(2**15 / math.prod(math.sqrt(1 + 2.0**(-2 * i)) for i in range(16))))
LLR_MAX = 31

# =============================================================================
# Arithmetic
# =============================================================================


def rnd(y, k):
    """Round half up of y / 2^k on Python integers."""
    if k == 0:
        return y
    return (y + (1 << (k - 1))) >> k


class Counter:
    def __init__(self):
        self.events = 0

    def sat(self, y, lo, hi):
        if y < lo:
            self.events += 1
            return lo
        if y > hi:
            self.events += 1
            return hi
        return y

    def sat16(self, y):
        return self.sat(y, -32768, 32767)


def full(count):
    return 1024 if count == 0 else count


def split(word):
    re = word & 0xFFFF
    im = (word >> 16) & 0xFFFF
    return re - 0x10000 if re & 0x8000 else re, im - 0x10000 if im & 0x8000 else im


def pack(re, im):
    return (re & 0xFFFF) | ((im & 0xFFFF) << 16)


def sine_cosine(phase):
    p = (phase >> 22) & 0x3FF
    q = p >> 8
    i = p & 0xFF
    a = SINE[i]
    b = SINE[255 - i]
    return [(a, b), (b, -a), (-a, -b), (-b, a)][q]


def rotate(x, phase, counter):
    s, c = sine_cosine(phase)
    re = counter.sat16(rnd(x[0] * c - x[1] * s, 15))
    im = counter.sat16(rnd(x[0] * s + x[1] * c, 15))
    return re, im


def cordic(x_in, counter):
    x = 256 * x_in[0]
    y = 256 * x_in[1]
    z = 0
    if x < 0:
        if y >= 0:
            x, y, z = y, -x, 1 << 20
        else:
            x, y, z = -y, x, -(1 << 20)
    for i in range(16):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ALPHA[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ALPHA[i]
    mag = counter.sat(rnd(x * KINV, 23), 0, 32767)
    angle = rnd(z, 6) & 0xFFFF
    if angle & 0x8000:
        angle -= 0x10000
    return mag, angle


def fold(v, g, d, m):
    values = [g * v]
    for j in range(1, m):
        values.append(g * d * (1 << (m - j)) - abs(values[-1]))
    return values


def demap_symbol(x, g, d, mod, k, counter):
    m = BITS_PER_AXIS[mod]
    folded = fold(x[0], g, d, m)
    if mod != 0:
        folded += fold(x[1], g, d, m)
    return [counter.sat(rnd(v, k), -LLR_MAX, LLR_MAX) for v in folded]


# =============================================================================
# Jobs
# =============================================================================


def desc_fields(word0, word1):
    return {
        "base": word0 & 0x3FF,
        "step": (word0 >> 10) & 0x7FF,
        "count": (word0 >> 21) & 0x7FF,
        "lo": word1 & 0x3FF,
        "hi": (word1 >> 10) & 0x3FF,
        "bank": (word1 >> 20) & 0xF,
        "mode": (word1 >> 24) & 0x7,
        "dir": (word1 >> 27) & 1,
    }


def config_ok(op, desc_valid, desc, param):
    """Configuration check of the unit document, section 3.2."""
    if op < OP_ADD or op > OP_DEMAP:
        return False
    if op == OP_DEMAP:
        wanted = 0b111 if param[0] & 8 else 0b101
    else:
        wanted = DESC_SET[op]
    if desc_valid != wanted:
        return False
    if desc[0]["dir"] != 0:
        return False
    if desc_valid & 2 and desc[1]["dir"] != 0:
        return False
    if desc_valid & 4 and desc[2]["dir"] != 1:
        return False
    n = full(desc[0]["count"])
    if desc_valid & 2 and full(desc[1]["count"]) != n:
        return False
    if op == OP_DEMAP:
        mod = param[0] & 7
        if mod > 4:
            return False
        if full(desc[2]["count"]) != (n * BITS_PER_SYMBOL[mod] + 3) // 4:
            return False
    elif desc_valid & 4 and full(desc[2]["count"]) != n:
        return False
    return True


def run_job(a, b, op, param):
    """Run one job on element lists a and b (32-bit words, linear streams).
    Returns (status, result0, result1, d_words)."""
    counter = Counter()
    n = len(a)
    xs = [split(w) for w in a]
    out = []
    r0 = 0
    r1 = None

    if op in (OP_ADD, OP_SUB):
        ys = [split(w) for w in b]
        sign = 1 if op == OP_ADD else -1
        for x, y in zip(xs, ys):
            out.append(pack(counter.sat16(x[0] + sign * y[0]), counter.sat16(x[1] + sign * y[1])))
    elif op == OP_COPY:
        out = list(a)
    elif op == OP_MAG2:
        k = (param[0] >> 8) & 0x1F
        for x in xs:
            out.append(pack(counter.sat(rnd(x[0]**2 + x[1]**2, k), 0, 32767), 0))
    elif op == OP_MAX:
        keys = [x[0] if param[0] & 1 else x[0]**2 + x[1]**2 for x in xs]
        best = max(keys)
        r0 = best & 0xFFFFFFFF
        r1 = keys.index(best)
    elif op == OP_ROT:
        f = param[1]
        phase0 = param[2]
        for e, x in enumerate(xs):
            out.append(pack(*rotate(x, (phase0 + e * f) & 0xFFFFFFFF, counter)))
        r0 = (phase0 + n * f) & 0xFFFFFFFF
    elif op == OP_CORDIC:
        for x in xs:
            out.append(pack(*cordic(x, counter)))
    elif op == OP_DEMAP:
        mod = param[0] & 7
        k = (param[0] >> 8) & 0x1F
        d = param[1] & 0xFFFF
        scale = (param[1] >> 16) & 0xFFFF
        llrs = []
        for e, x in enumerate(xs):
            g = (b[e] & 0xFFFF) if param[0] & 8 else scale
            llrs += demap_symbol(x, g, d, mod, k, counter)
        llrs += [0] * (-len(llrs) % 4)
        for w in range(len(llrs) // 4):
            out.append(sum((llrs[4 * w + t] & 0xFF) << (8 * t) for t in range(4)))
    if r1 is None:
        r1 = min(counter.events, 0xFFFF)
        status = CST_SATURATED if counter.events else CST_DONE
    else:
        status = CST_DONE
    return status, r0, r1, out
