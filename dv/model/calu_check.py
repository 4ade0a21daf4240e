#!/usr/bin/env python3
# =============================================================================
# calu_check.py : model CALU jobs against NumPy and double precision
# =============================================================================

import argparse
import sys
import zlib

import numpy as np

import ak_job
import unit_ref

OPS = {"add": 1, "sub": 2, "copy": 3, "mag2": 4, "max": 5, "rot": 6, "cordic": 7, "demap": 8}
A_BANK, B_BANK, D_BANK = 3, 4, 5

failures = 0


def fail(text):
    global failures
    failures += 1
    print("FAIL", text)


def pack(re, im):
    return (np.asarray(re, np.int64) & 0xFFFF) | ((np.asarray(im, np.int64) & 0xFFFF) << 16)


def unpack(words):
    words = np.asarray(words, np.int64)
    re = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    im = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return re, im


def rnd(y, k):
    y = np.asarray(y, np.int64)
    return y if k == 0 else (y + (1 << (k - 1))) >> k


def random_words(rng, n, full_scale=True):
    if full_scale:
        re = rng.integers(-32768, 32768, n)
        im = rng.integers(-32768, 32768, n)
    else:
        amplitude = rng.uniform(256, 30000, n)
        angle = rng.uniform(-np.pi, np.pi, n)
        re = np.round(amplitude * np.cos(angle)).astype(np.int64)
        im = np.round(amplitude * np.sin(angle)).astype(np.int64)
    return pack(re, im)


def job(op, banks, n, params, d_count=None, with_b=None):
    with_b = op in (1, 2) if with_b is None else with_b
    descs = [ak_job.desc(A_BANK, count=n & 0x3FF), None, None]
    if with_b:
        descs[1] = ak_job.desc(B_BANK, count=n & 0x3FF)
    if op != 5:
        descs[2] = ak_job.desc(D_BANK, count=(n if d_count is None else d_count) & 0x3FF, direction=1)
    return ak_job.run("calu", op, descs, params, banks)


# =============================================================================
# Element operations, exact
# =============================================================================


def check_elementwise(rng, name):
    n = int(rng.integers(1, 1025))
    banks = np.zeros((16, 1024), np.uint32)
    banks[A_BANK, :n] = random_words(rng, n)
    banks[B_BANK, :n] = random_words(rng, n)
    a_re, a_im = unpack(banks[A_BANK, :n])
    b_re, b_im = unpack(banks[B_BANK, :n])
    k = int(rng.integers(0, 32))
    op = OPS[name]
    params = [k << 8] if name == "mag2" else []
    image, status, results = job(op, banks, n, params)
    if name == "add":
        re, im = a_re + b_re, a_im + b_im
    elif name == "sub":
        re, im = a_re - b_re, a_im - b_im
    elif name == "copy":
        re, im = a_re, a_im
    else:
        re, im = rnd(a_re ** 2 + a_im ** 2, k), np.zeros(n, np.int64)
    lo = 0 if name == "mag2" else -32768
    events = int(np.sum((re < lo) | (re > 32767)) + np.sum((im < -32768) | (im > 32767)))
    expect = pack(np.clip(re, lo, 32767), np.clip(im, -32768, 32767))
    if not np.array_equal(image[D_BANK, :n], expect.astype(np.uint32)):
        bad = int(np.argmax(image[D_BANK, :n] != expect))
        fail(f"{name} n={n}: element {bad} model {image[D_BANK, bad]:08x} numpy {int(expect[bad]):08x}")
    want = (3 if events else 0, [0, min(events, 0xFFFF)])
    if (status, results) != want:
        fail(f"{name} n={n}: status and results {status} {results}, numpy {want}")


def check_max(rng):
    n = int(rng.integers(1, 1025))
    banks = np.zeros((16, 1024), np.uint32)
    words = random_words(rng, n)
    if n > 3:
        words[n // 2] = words[n // 3]
    banks[A_BANK, :n] = words
    re, im = unpack(words)
    for key_real in (0, 1):
        key = re if key_real else re * re + im * im
        _, status, results = job(5, banks, n, [key_real])
        best = int(key.max())
        want = [best & 0xFFFFFFFF, int(np.argmax(key == best))]
        if status != 0 or results != want:
            fail(f"max key {key_real} n={n}: model {status} {results}, numpy {want}")


# =============================================================================
# ROT and CORDIC, exact and against double precision
# =============================================================================


def sine_table():
    return np.round(32767 * np.sin(np.pi * (2 * np.arange(256) + 1) / 1024)).astype(np.int64)


def check_rot(rng):
    n = 1024
    banks = np.zeros((16, 1024), np.uint32)
    words = random_words(rng, n)
    banks[A_BANK] = words
    f = int(rng.integers(0, 2 ** 32))
    phi0 = int(rng.integers(0, 2 ** 32))
    image, status, results = job(6, banks, n, [0, f, phi0])
    phi = (phi0 + np.arange(n, dtype=np.uint64) * f) % 2 ** 32
    p = (phi >> 22).astype(np.int64)
    table = sine_table()
    angle = 2 * np.pi * (p + 0.5) / 1024
    s = np.round(32767 * np.sin(angle)).astype(np.int64)
    c = np.round(32767 * np.cos(angle)).astype(np.int64)
    # the table holds the same values; read through it for the exact check
    q, i = p >> 8, p & 255
    s_tab = np.select([q == 0, q == 1, q == 2], [table[i], table[255 - i], -table[i]], -table[255 - i])
    c_tab = np.select([q == 0, q == 1, q == 2], [table[255 - i], -table[i], -table[255 - i]], table[i])
    if not (np.array_equal(s, s_tab) and np.array_equal(c, c_tab)):
        fail("rot: quadrant table differs from round(32767 sin) of the table angle")
    re, im = unpack(words)
    out_re = rnd(re * c - im * s, 15)
    out_im = rnd(re * s + im * c, 15)
    events = int(np.sum((out_re < -32768) | (out_re > 32767)) + np.sum((out_im < -32768) | (out_im > 32767)))
    expect = pack(np.clip(out_re, -32768, 32767), np.clip(out_im, -32768, 32767)).astype(np.uint32)
    if not np.array_equal(image[D_BANK], expect):
        bad = int(np.argmax(image[D_BANK] != expect))
        fail(f"rot: element {bad} model {image[D_BANK, bad]:08x} numpy {int(expect[bad]):08x}")
    end = (phi0 + n * f) % 2 ** 32
    if status != (3 if events else 0) or results != [end, min(events, 0xFFFF)]:
        fail(f"rot: status {status} results {results}, expected end phase {end:08x} and {events} events")

    # double precision bound
    got_re, got_im = unpack(image[D_BANK])
    ideal = (re + 1j * im) * np.exp(1j * 2 * np.pi * phi.astype(np.float64) / 2 ** 32)
    fine = (np.abs(ideal.real) < 32000) & (np.abs(ideal.imag) < 32000)
    bound = np.abs(re + 1j * im) * np.pi / 1024 + 2
    error = np.maximum(np.abs(got_re - ideal.real), np.abs(got_im - ideal.imag))
    if np.any(error[fine] > bound[fine]):
        fail(f"rot: error {error[fine].max():.2f} LSB above the bound")


def check_rot_spur(rng):
    """Eight chained ROT jobs of 1,024 elements, each starting at the end
    phase of the one before, on a constant input of amplitude 32,000."""
    banks = np.zeros((16, 1024), np.uint32)
    banks[A_BANK] = pack(np.full(1024, 32000), np.zeros(1024))
    f = int(rng.integers(0, 2 ** 32))
    phase = int(rng.integers(0, 2 ** 32))
    start = phase
    pieces = []
    for _ in range(8):
        image, status, results = job(6, banks, 1024, [0, f, phase])
        pieces.append(image[D_BANK].copy())
        phase = results[0]
    if phase != (start + 8192 * f) % 2 ** 32:
        fail("rot: end phase of the chain is not phi_0 + 8192 f")
    re, im = unpack(np.concatenate(pieces))
    window = np.blackman(8192) ** 2
    spectrum = np.abs(np.fft.fft((re + 1j * im) * window)) ** 2
    peak = int(np.argmax(spectrum))
    near = (np.arange(8192) - peak + 4096) % 8192 - 4096
    level = 10 * np.log10(spectrum[np.abs(near) > 12].max() / spectrum[peak])
    if level > -56:
        fail(f"rot: largest spur {level:.1f} dBc, bound -56 dBc")
    print(f"calu_check: rot spur {level:.1f} dBc over 8 chained jobs")


ALPHA = [round(2 ** 21 * np.arctan(2.0 ** -i) / np.pi) for i in range(16)]


def cordic_exact(re, im):
    x, y, z = 256 * int(re), 256 * int(im), 0
    if x < 0 and y >= 0:
        x, y, z = y, -x, 1 << 20
    elif x < 0 and y < 0:
        x, y, z = -y, x, -(1 << 20)
    for i in range(16):
        xs, ys = x >> i, y >> i
        if y >= 0:
            x, y, z = x + ys, y - xs, z + ALPHA[i]
        else:
            x, y, z = x - ys, y + xs, z - ALPHA[i]
    raw = (x * 19898 + (1 << 22)) >> 23
    angle = ((z + 32) >> 6) & 0xFFFF
    return min(max(raw, 0), 32767), angle - 65536 if angle >= 32768 else angle, raw > 32767


def check_cordic(rng, threshold):
    n = 1024
    banks = np.zeros((16, 1024), np.uint32)
    words = random_words(rng, n, full_scale=bool(rng.integers(0, 2)))
    small = rng.uniform(32, 600, 256)
    turn = rng.uniform(-np.pi, np.pi, 256)
    words[4:260] = pack(np.round(small * np.cos(turn)), np.round(small * np.sin(turn)))
    words[:4] = pack([-32768, 32767, -32768, 0], [-32768, -32768, 0, 0])
    banks[A_BANK] = words
    image, status, results = job(7, banks, n, [])
    re, im = unpack(words)
    magnitude, angle = unpack(image[D_BANK])
    ideal_mag = np.hypot(re, im)
    ideal_angle = np.arctan2(im, re) / np.pi * 32768
    fine = ideal_mag < 32767 - 2
    if np.any(np.abs(magnitude[fine] - ideal_mag[fine]) > 2):
        fail(f"cordic: magnitude error {np.abs(magnitude[fine] - ideal_mag[fine]).max():.2f} LSB above 2")
    diff = (angle - ideal_angle + 32768) % 65536 - 32768
    for least, bound in ((threshold, 2), (threshold // 4, 4)):
        big = ideal_mag >= least
        if np.any(np.abs(diff[big]) > bound):
            worst = int(np.argmax(np.where(big, np.abs(diff), 0)))
            fail(f"cordic: angle error {abs(diff[worst]):.2f} LSB above {bound} for |A| = {ideal_mag[worst]:.0f} "
                 f"(bound applied from |A| >= {least})")
    exact = [cordic_exact(r, i) for r, i in zip(re, im)]
    events = sum(e[2] for e in exact)
    expect = pack([e[0] for e in exact], [e[1] for e in exact]).astype(np.uint32)
    if not np.array_equal(image[D_BANK], expect):
        bad = int(np.argmax(image[D_BANK] != expect))
        fail(f"cordic: element {bad} model {image[D_BANK, bad]:08x} numpy {int(expect[bad]):08x}")
    if status != (3 if events else 0) or results != [0, events]:
        fail(f"cordic: status {status} results {results} with {events} clamped magnitudes")


# =============================================================================
# DEMAP against the floating-point max-log LLR
# =============================================================================


def gray_axis(m):
    """Labels of the positive levels +1, +3, ... of one axis, first bit at
    the left, from the table of the document."""
    return {1: [0], 2: [0b00, 0b01], 3: [0b001, 0b000, 0b010, 0b011],
            4: [0b0011, 0b0010, 0b0000, 0b0001, 0b0101, 0b0100, 0b0110, 0b0111]}[m]


def check_demap(rng, mod, weight):
    bits = [1, 2, 4, 6, 8][mod]
    m = 1 if mod <= 1 else bits // 2
    axes = 1 if mod == 0 else 2
    n = int(rng.integers(1, 1025))
    d_words = (n * bits + 3) // 4
    if d_words > 1024:
        n = 4096 // bits
        d_words = (n * bits + 3) // 4
    spacing = int(rng.integers(200, 2000))
    k = int(rng.integers(8, 16))
    scale = int(rng.integers(1, 1 << 12))
    banks = np.zeros((16, 1024), np.uint32)
    top = spacing * (2 ** m + 1)
    re = rng.integers(-top, top + 1, n)
    im = rng.integers(-top, top + 1, n)
    banks[A_BANK, :n] = pack(np.clip(re, -32768, 32767), np.clip(im, -32768, 32767))
    weights = rng.integers(0, 1 << 12, n)
    if weight:
        banks[B_BANK, :n] = pack(weights, rng.integers(-32768, 32768, n))
    params = [mod | weight << 3 | k << 8, spacing | scale << 16]
    image, status, results = job(8, banks, n, params, d_count=d_words, with_b=bool(weight))
    data = image[D_BANK, :d_words].astype(np.uint64)
    llr_bytes = np.stack([(data >> (8 * b)) & 0xFF for b in range(4)], axis=1).reshape(-1)
    llr = ((llr_bytes.astype(np.int64) ^ 0x80) - 0x80)
    if np.any(llr_bytes[n * bits:] != 0):
        fail(f"demap mod {mod}: bytes after the last LLR are not zero")
    if np.any(np.abs(llr) > 31):
        fail(f"demap mod {mod}: an LLR beyond +-31")

    # labels of every level of the axis, in units of d: negative level -a has
    # the label of +a with the first bit set
    positive = gray_axis(m)
    levels = []
    labels = []
    for index, label in enumerate(positive):
        amplitude = 2 * index + 1
        levels += [amplitude, -amplitude]
        labels += [label, label | (1 << (m - 1))]
    levels = np.array(levels, np.float64) * spacing

    clamps = 0
    worst = 0.0
    for e in range(n):
        g = int(weights[e]) if weight else scale
        values = [re[e], im[e]][:axes]
        for axis, v in enumerate(values):
            v = float(np.clip(v, -32768, 32767))
            for j in range(m):
                bit = m - 1 - j
                d0 = min((v - a) ** 2 for a, lab in zip(levels, labels) if not (lab >> bit) & 1)
                d1 = min((v - a) ** 2 for a, lab in zip(levels, labels) if (lab >> bit) & 1)
                ml = (d1 - d0) / (4 * spacing)
                lam = g * ml / 2 ** k
                got = int(llr[e * bits + axis * m + j])
                if abs(lam) > 31.5:
                    clamps += 1
                if abs(ml) <= 2 * spacing:
                    error = abs(got - np.clip(lam, -31, 31))
                    worst = max(worst, error)
                    if error > 0.5:
                        fail(f"demap mod {mod} symbol {e} llr {axis * m + j}: model {got}, max-log {lam:.2f}")
                        return
                # ak_calu.rst 5.7: "same sign" read as "not the opposite sign", since a
                # small g rounds the folded value to 0, which the magnitude bound allows
                elif got * lam < 0 or abs(got) < min(31, g * 2 * spacing / 2 ** k) - 0.5:
                    fail(f"demap mod {mod} symbol {e} llr {axis * m + j}: model {got}, max-log {lam:.2f} "
                         "outside the folded region")
                    return
    if status not in (0, 3) or results[0] != 0:
        fail(f"demap mod {mod}: status {status} results {results}")
    if status == 0 and clamps:
        fail(f"demap mod {mod}: {clamps} LLRs beyond 31 but no saturation reported")
    print(f"calu_check: demap mod {mod} weight {weight} n={n}: worst error {worst:.3f} LSB")


# =============================================================================
# Refused configurations and bounds faults
# =============================================================================


def check_refused():
    banks = np.zeros((16, 1024), np.uint32)
    banks[A_BANK] = np.arange(1024)
    a = ak_job.desc(A_BANK, count=16)
    b = ak_job.desc(B_BANK, count=16)
    d = ak_job.desc(D_BANK, count=16, direction=1)
    cases = {
        "op 0": (0, [a, b, d], []),
        "op 9": (9, [a, b, d], []),
        "add without B": (1, [a, None, d], []),
        "copy with B": (3, [a, b, d], []),
        "slot 3 named": (3, [a, None, d, ak_job.desc(6)], []),
        "A written": (3, [ak_job.desc(A_BANK, count=16, direction=1), None, d], []),
        "D read": (3, [a, None, ak_job.desc(D_BANK, count=16)], []),
        "B count": (1, [a, ak_job.desc(B_BANK, count=15), d], []),
        "D count": (4, [a, None, ak_job.desc(D_BANK, count=17, direction=1)], []),
        "demap D count": (8, [a, None, ak_job.desc(D_BANK, count=16, direction=1)], [3]),
        "demap mod 5": (8, [a, None, ak_job.desc(D_BANK, count=20, direction=1)], [5]),
        "demap weight without B": (8, [a, None, ak_job.desc(D_BANK, count=16, direction=1)], [2 | 8]),
        "max with D": (5, [a, None, d], []),
    }
    for name, (op, descs, params) in cases.items():
        image, status, results = ak_job.run("calu", op, descs, params, banks)
        if status != 4 or results != [0, 0] or not np.array_equal(image, banks):
            fail(f"refused {name}: status {status} results {results}, expected 4 and no write")

    # a read window that ends inside the stream
    image, status, results = ak_job.run("calu", 3, [ak_job.desc(A_BANK, count=16, hi=7), None, d], [], banks)
    if status != 2 or results != [0, 0]:
        fail(f"bounds: status {status} results {results}, expected 2")


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default="amber")
    parser.add_argument("--rounds", type=int, default=4)
    parser.add_argument("--cordic-angle-from", type=int, default=256,
                        help="smallest |A| at which the 2 LSB angle bound is checked (4 LSB from a quarter of it)")
    args = parser.parse_args()
    rng = np.random.default_rng(zlib.crc32(args.seed.encode()))

    check_refused()
    for _ in range(args.rounds):
        for name in ("add", "sub", "copy", "mag2"):
            check_elementwise(rng, name)
        check_max(rng)
        check_rot(rng)
        check_cordic(rng, args.cordic_angle_from)
    check_rot_spur(rng)
    for mod in range(5):
        check_demap(rng, mod, weight=mod % 2)
    print(f"calu_check: {failures} failure(s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
