#!/usr/bin/env python3
# =============================================================================
# bounds.py : ak_calu error bounds against double precision
# =============================================================================

import argparse
import math
import sys
import zlib

import numpy as np

import calu_model as cm

# Bounds of the unit document, section 5.7
ROT_PHASE_RAD = math.pi / 1024
ROT_EXTRA_LSB = 2.0
ROT_SPUR_DBC = -56.0
CORDIC_ANGLE_LSB = {256: 2.0, 64: 4.0}
CORDIC_MAG_LSB = 2.0
DEMAP_EXACT_LSB = 0.5

ANGLE_LSB = math.pi / 32768


def seed_of(name):
    return zlib.crc32(name.encode())


def random_words(rng, count):
    """Complex inputs from full scale down, with the corners included."""
    values = rng.integers(-32768, 32768, size=(count, 2))
    values >>= rng.integers(0, 12, size=(count, 1))
    corners = [(-32768, -32768), (-32768, 32767), (32767, 32767), (-32768, 0), (0, -32768),
               (32767, -32768), (0, 0), (-1, 0), (1, 1), (0, 32767)]
    values[:len(corners)] = corners
    return [(int(a), int(b)) for a, b in values]


# =============================================================================
# ROT
# =============================================================================


def check_rot(rng, count, spur_runs):
    failures = 0
    worst_phase = 0.0
    worst_excess = -math.inf
    for x in random_words(rng, count):
        phase = int(rng.integers(0, 2**32))
        p = (phase >> 22) & 0x3FF
        table_angle = 2 * math.pi * (p + 0.5) / 1024
        true_angle = 2 * math.pi * phase / 2**32
        s, c = cm.sine_cosine(phase)
        # the table entries stand for the rounded sine and cosine of the table angle
        if abs(s - 32767 * math.sin(table_angle)) > 0.5 or abs(c - 32767 * math.cos(table_angle)) > 0.5:
            print(f"FAIL rot table at phase {phase:#x}: {s} {c}")
            failures += 1
        worst_phase = max(worst_phase, abs(table_angle - true_angle))
        counter = cm.Counter()
        re, im = cm.rotate(x, phase, counter)
        ideal = complex(*x) * complex(math.cos(true_angle), math.sin(true_angle))
        if counter.events == 0:
            limit = abs(complex(*x)) * ROT_PHASE_RAD + ROT_EXTRA_LSB
            err = max(abs(re - ideal.real), abs(im - ideal.imag))
            worst_excess = max(worst_excess, err - limit)
            if err > limit:
                print(f"FAIL rot x={x} phase={phase:#x}: error {err:.2f} above {limit:.2f}")
                failures += 1
        elif abs(ideal.real) <= 32767 and abs(ideal.imag) <= 32767 and abs(complex(*x)) < 32000:
            print(f"FAIL rot x={x} phase={phase:#x}: saturated without cause")
            failures += 1
    if worst_phase > ROT_PHASE_RAD + 1e-12:
        print(f"FAIL rot phase error {worst_phase:.6f} rad")
        failures += 1

    # spurious tones of a constant input
    size = 8192
    n = np.arange(size)
    window = (0.35875 - 0.48829 * np.cos(2 * np.pi * n / size) + 0.14128 * np.cos(4 * np.pi * n / size)
              - 0.01168 * np.cos(6 * np.pi * n / size))
    worst_spur = -300.0
    for _ in range(spur_runs):
        f = int(rng.integers(0, 2**32))
        phase0 = int(rng.integers(0, 2**32))
        counter = cm.Counter()
        out = [cm.rotate((32000, 0), (phase0 + e * f) & 0xFFFFFFFF, counter) for e in range(size)]
        z = np.array([complex(a, b) for a, b in out]) * window
        spectrum = np.abs(np.fft.fft(z))
        peak = int(np.argmax(spectrum))
        rest = spectrum.copy()
        rest[(np.arange(-6, 7) + peak) % size] = 0
        spur = 20 * math.log10(rest.max() / spectrum[peak])
        worst_spur = max(worst_spur, spur)
    if worst_spur > ROT_SPUR_DBC:
        print(f"FAIL rot spurious tone {worst_spur:.1f} dBc above {ROT_SPUR_DBC} dBc")
        failures += 1
    print(f"rot: phase error {worst_phase:.5f} rad (bound {ROT_PHASE_RAD:.5f}), output error "
          f"{worst_excess:+.2f} LSB from its bound, spur {worst_spur:.1f} dBc (bound {ROT_SPUR_DBC})")
    return failures


# =============================================================================
# CORDIC
# =============================================================================


def check_cordic(rng, count):
    failures = 0
    worst_angle = {limit: 0.0 for limit in CORDIC_ANGLE_LSB}
    worst_mag = 0.0
    for x in random_words(rng, count):
        counter = cm.Counter()
        mag, angle = cm.cordic(x, counter)
        true_mag = abs(complex(*x))
        true_angle = math.atan2(x[1], x[0])
        if true_mag <= 32767:
            err = abs(mag - true_mag)
            worst_mag = max(worst_mag, err)
            if err > CORDIC_MAG_LSB or counter.events:
                print(f"FAIL cordic x={x}: magnitude {mag} against {true_mag:.2f}")
                failures += 1
        elif 32767 - mag > CORDIC_MAG_LSB:
            print(f"FAIL cordic x={x}: magnitude {mag} should be full scale")
            failures += 1
        diff = (angle * ANGLE_LSB - true_angle + math.pi) % (2 * math.pi) - math.pi
        for limit, bound in CORDIC_ANGLE_LSB.items():
            if true_mag >= limit:
                worst_angle[limit] = max(worst_angle[limit], abs(diff) / ANGLE_LSB)
                if abs(diff) / ANGLE_LSB > bound:
                    print(f"FAIL cordic x={x}: angle {angle} against {true_angle / ANGLE_LSB:.2f} LSB")
                    failures += 1
    print(f"cordic: magnitude error {worst_mag:.2f} LSB (bound {CORDIC_MAG_LSB}), angle error " +
          ", ".join(f"{worst_angle[k]:.2f} LSB for |x| >= {k} (bound {v})" for k, v in CORDIC_ANGLE_LSB.items()))
    return failures


# =============================================================================
# DEMAP
# =============================================================================


def axis_labels(m):
    """Gray labels of the axis levels -(2^m - 1) .. 2^m - 1 in units of d, as
    implied by the fold, computed from noise-free levels."""
    labels = {}
    for a in range(-(2**m - 1), 2**m, 2):
        bits = []
        for value in cm.fold(a, 1, 1, m):
            bits.append(0 if value > 0 else 1)
        labels[a] = bits
    return labels


def max_log(v, d, m, labels):
    """Floating-point max-log LLR of every bit of one axis, over 4d."""
    out = []
    for j in range(m):
        zero = min((v - a * d)**2 for a, bits in labels.items() if bits[j] == 0)
        one = min((v - a * d)**2 for a, bits in labels.items() if bits[j] == 1)
        out.append((one - zero) / (4 * d))
    return out


def check_demap(rng, count):
    failures = 0
    worst_exact = 0.0
    checked = 0
    for mod in range(5):
        m = cm.BITS_PER_AXIS[mod]
        labels = axis_labels(m)
        for _ in range(count):
            d = int(rng.integers(1, 4096 >> (m - 1)))
            g = int(rng.integers(0, 65536))
            k = int(rng.integers(8, 32))
            reach = min(32767, (2**m + 2) * d)
            x = (int(rng.integers(-reach, reach + 1)), int(rng.integers(-reach, reach + 1)))
            if rng.integers(0, 8) == 0:
                x = (int(rng.choice([-32768, 32767])), int(rng.choice([-32768, 32767])))
            counter = cm.Counter()
            llrs = cm.demap_symbol(x, g, d, mod, k, counter)
            axes = [x[0]] if mod == 0 else [x[0], x[1]]
            ref = []
            for v in axes:
                ref += max_log(float(v), float(d), m, labels)
            floor_mag = min(31.0, g * 2 * d / 2**k) - 0.5
            for llr, ml in zip(llrs, ref):
                lam = g * ml / 2**k
                checked += 1
                if abs(ml) <= 2 * d:
                    err = abs(llr - max(-31.0, min(31.0, lam)))
                    worst_exact = max(worst_exact, err)
                    if err > DEMAP_EXACT_LSB + 1e-9:
                        print(f"FAIL demap mod {mod} x={x} g={g} d={d} k={k}: {llr} against {lam:.3f}")
                        failures += 1
                else:
                    if lam != 0 and llr != 0 and (llr > 0) != (lam > 0):
                        print(f"FAIL demap mod {mod} x={x}: sign of {llr} against {lam:.3f}")
                        failures += 1
                    if abs(llr) < floor_mag - 1e-9:
                        print(f"FAIL demap mod {mod} x={x} g={g} d={d} k={k}: |{llr}| below {floor_mag:.3f}")
                        failures += 1
    print(f"demap: {checked} LLRs, error {worst_exact:.3f} LSB where |ML| <= 2d (bound {DEMAP_EXACT_LSB})")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default="amber")
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("--spur-runs", type=int, default=8)
    args = parser.parse_args()
    rng = np.random.default_rng(seed_of(args.seed))
    failures = check_rot(rng, args.count, args.spur_runs)
    failures += check_cordic(rng, args.count)
    failures += check_demap(rng, args.count)
    print(f"calu bounds ({args.seed}): {failures} failure(s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
