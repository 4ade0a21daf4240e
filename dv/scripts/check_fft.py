#!/usr/bin/env python3
# =============================================================================
# check_fft.py : SQNR of a captured FFT against NumPy
# =============================================================================
"""Reads fft_in.hex, fft_out.hex and fft_result.txt from a run folder and
compares the block-floating-point output with a double-precision FFT."""

import argparse
import sys
from pathlib import Path

import numpy as np


def read_words(path):
    words = [int(line, 16) for line in path.read_text().split()]
    if not words:
        raise ValueError(f"{path} is empty")
    return np.array(words, dtype=np.uint32)


def to_complex(words):
    i_values = (words & 0xFFFF).astype(np.uint16).view(np.int16).astype(float)
    q_values = (words >> 16).astype(np.uint16).view(np.int16).astype(float)
    return i_values + 1j * q_values


def read_result(path):
    fields = {}
    for line in path.read_text().splitlines():
        key, value = line.split()
        fields[key] = value
    return int(fields["exponent"]), fields


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("run", help="run folder of the testbench")
    parser.add_argument("--min-sqnr", type=float, default=60.0, help="bound in dB")
    parser.add_argument("--inverse", action="store_true")
    args = parser.parse_args()

    run = Path(args.run)
    try:
        x = to_complex(read_words(run / "fft_in.hex"))
        y = to_complex(read_words(run / "fft_out.hex"))
        exponent, _ = read_result(run / "fft_result.txt")
    except (OSError, ValueError, KeyError) as error:
        print(f"check_fft: FAIL, {error}")
        return 1
    if x.size != y.size or x.size not in (16, 64, 256, 1024):
        print(f"check_fft: FAIL, {x.size} inputs and {y.size} outputs")
        return 1

    # The hardware transform carries no 1/N, as NumPy's forward one
    reference = np.fft.ifft(x) * x.size if args.inverse else np.fft.fft(x)
    measured = y * 2.0 ** exponent
    signal = np.sum(np.abs(reference) ** 2)
    noise = np.sum(np.abs(reference - measured) ** 2)
    if signal == 0:
        print("check_fft: FAIL, input block is all zero")
        return 1
    sqnr = np.inf if noise == 0 else 10 * np.log10(signal / noise)
    peak = np.max(np.abs(x))
    level = 20 * np.log10(max(np.max(np.abs(np.r_[x.real, x.imag])), 1) / 32767)
    verdict = "PASS" if sqnr >= args.min_sqnr else "FAIL"
    (run / "fft_sqnr.txt").write_text(f"sqnr_db {sqnr:.2f}\nexponent {exponent}\n"
                                      f"input_peak_dbfs {level:.1f}\n")
    print(f"check_fft: {verdict}, N={x.size} SQNR {sqnr:.2f} dB (bound {args.min_sqnr} dB), "
          f"exponent {exponent}, input peak {peak:.0f} ({level:.1f} dBFS)")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
