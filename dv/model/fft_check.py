#!/usr/bin/env python3
# =============================================================================
# fft_check.py : model FFT against a double-precision FFT
# =============================================================================

import argparse
import ctypes
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
LIBRARY = ROOT / "build" / "model" / "libak_model.so"

BANK_BASE = 0x80000
SQNR_LIMIT_DB = 60.0
SEEDS = {"fft_levels": 20261}


# -----------------------------------------------------------------------------
# Model access
# -----------------------------------------------------------------------------

def open_model():
    lib = ctypes.CDLL(str(LIBRARY))
    lib.ak_model_read_word.restype = ctypes.c_uint32
    lib.ak_model_run_job.restype = ctypes.c_int
    return lib


def descriptor(base, step, count, bank, mode, direction):
    word0 = (base & 0x3FF) | (step & 0x7FF) << 10 | (count & 0x7FF) << 21
    word1 = 0 | (1023 << 10) | (bank & 15) << 20 | (mode & 7) << 24 | (direction & 1) << 27
    return word0, word1


def pack(values):
    re = np.round(values.real).astype(np.int64) & 0xFFFF
    im = np.round(values.imag).astype(np.int64) & 0xFFFF
    return (re | im << 16).astype(np.uint32)


def unpack(words):
    words = np.asarray(words, dtype=np.uint32)
    re = (words & 0xFFFF).astype(np.int16).astype(np.float64)
    im = (words >> 16).astype(np.int16).astype(np.float64)
    return re + 1j * im


def run_fft(lib, samples, size_code, inverse, scan):
    n = len(samples)
    stages = size_code + 2
    for index, word in enumerate(pack(samples)):
        lib.ak_model_load_word(BANK_BASE + 4 * index, int(word))

    # A is the input bank 0, B the work bank 1
    if scan:
        a = descriptor(0, 0, n, 0, 0, 0)
    else:
        a = descriptor(0, stages | 1 << 6, n, 0, 6, 0)
    b = descriptor(0, stages, n, 1, 6, 1)
    desc = (ctypes.c_uint32 * 8)(a[0], a[1], b[0], b[1], 0, 0, 0, 0)
    param = (ctypes.c_uint32 * 4)(size_code | int(inverse) << 2 | int(scan) << 3, 0, 0, 0)
    result = (ctypes.c_uint32 * 2)()
    status = lib.ak_model_run_job(0, 1, 3, desc, param, result)

    exponent = ctypes.c_int32(result[0]).value
    out_bank = (result[1] >> 20) & 1
    words = [lib.ak_model_read_word(BANK_BASE + 0x1000 * out_bank + 4 * k) for k in range(n)]
    return status, exponent, result[1], unpack(words)


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--verbose", action="store_true")
    args = parser.parse_args()

    if not LIBRARY.exists():
        print(f"fft_check: {LIBRARY} not built", file=sys.stderr)
        return 2
    lib = open_model()
    rng = np.random.default_rng(SEEDS["fft_levels"])
    failures = 0
    worst = math.inf

    for size_code in range(4):
        n = 4 ** (size_code + 2)
        for inverse in (False, True):
            for level_db in range(0, -49, -3):
                peak = 32767 * 10 ** (level_db / 20)
                samples = np.round(rng.uniform(-peak, peak, n)) + 1j * np.round(rng.uniform(-peak, peak, n))
                status, exponent, word1, out = run_fft(lib, samples, size_code, inverse, scan=True)
                reference = np.fft.ifft(samples) * n if inverse else np.fft.fft(samples)
                measured = out * 2.0 ** exponent
                noise = np.sum(np.abs(measured - reference) ** 2)
                sqnr = 10 * math.log10(np.sum(np.abs(reference) ** 2) / max(noise, 1e-30))
                worst = min(worst, sqnr)
                ok = status in (0, 3) and (word1 & 0xFFFF) == 0 and sqnr >= SQNR_LIMIT_DB
                if not ok:
                    failures += 1
                if args.verbose or not ok:
                    print(f"N={n:5d} {'inv' if inverse else 'fwd'} level {level_db:4d} dB: "
                          f"status {status} E={exponent:3d} sat {word1 & 0xFFFF} SQNR {sqnr:6.2f} dB"
                          f"{'' if ok else '  FAIL'}")

    # a fixed h_in without the headroom pass gives the same result as the
    # scan when h_in equals the true headroom
    samples = np.round(rng.uniform(-2000, 2000, 256)) + 1j * np.round(rng.uniform(-2000, 2000, 256))
    scanned = run_fft(lib, samples, 2, False, scan=True)
    re = samples.real.astype(np.int64)
    im = samples.imag.astype(np.int64)

    def headroom(v):
        v = int(v) & 0xFFFF
        sign = v >> 15
        count = 0
        for bit in range(15, -1, -1):
            if (v >> bit) & 1 != sign:
                break
            count += 1
        return count - 1

    h_in = min(min(headroom(v) for v in re), min(headroom(v) for v in im))
    for index, word in enumerate(pack(samples)):
        lib.ak_model_load_word(BANK_BASE + 4 * index, int(word))
    stages = 4
    a = descriptor(0, stages | 1 << 6, 256, 0, 6, 0)
    b = descriptor(0, stages, 256, 1, 6, 1)
    desc = (ctypes.c_uint32 * 8)(a[0], a[1], b[0], b[1], 0, 0, 0, 0)
    param = (ctypes.c_uint32 * 4)(2 | h_in << 4, 0, 0, 0)
    result = (ctypes.c_uint32 * 2)()
    lib.ak_model_run_job(0, 1, 3, desc, param, result)
    words = [lib.ak_model_read_word(BANK_BASE + 4 * k) for k in range(256)]
    if ctypes.c_int32(result[0]).value != scanned[1] or not np.array_equal(unpack(words), scanned[3]):
        print("fft_check: h_in run differs from the headroom-pass run")
        failures += 1

    print(f"fft_check: worst SQNR {worst:.2f} dB over 4 sizes, 2 directions, 0 to -48 dB; "
          f"{failures} failure(s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
