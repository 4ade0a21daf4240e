#!/usr/bin/env python3
# =============================================================================
# framing.py : team OFDM and single-carrier framings for the sample ports
# =============================================================================
"""Writes sample-port stimulus files for the top-level testbench.

The framings are the team's own test waveforms and follow no standard. Each
port file holds one sample a line as two 12-bit two's complement hex values,
I then Q. frameP.json beside them, P being the first port written, records
the parameters and payload so that tests can derive expected results.
"""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

FULL_SCALE = 2047

# =============================================================================
# OFDM framing
# =============================================================================

OFDM_N = 256
OFDM_CP = 32
OFDM_USED = np.r_[1:105, 152:256]       # +1..+104 and -104..-1, DC null
OFDM_PILOTS = np.array([13, 39, 65, 91, 165, 191, 217, 243])
OFDM_DATA = np.setdiff1d(OFDM_USED, OFDM_PILOTS)
SHORT_PERIOD = 64
SHORT_REPEATS = 4


def qam(bits, order):
    """Gray-mapped square QAM with unit average power."""
    per_axis = int(np.sqrt(order))
    width = int(np.log2(per_axis))
    groups = bits.reshape(-1, 2, width)
    weights = 1 << np.arange(width - 1, -1, -1)
    binary = (groups * weights).sum(axis=2)
    gray = binary ^ (binary >> 1)
    levels = 2 * gray - (per_axis - 1)
    scale = np.sqrt(2 * (order - 1) / 3)
    return (levels[:, 0] + 1j * levels[:, 1]) / scale


def ofdm_frame(rng, symbols, order):
    """Short training, long training and data symbols, with their payload."""
    short_bins = np.zeros(OFDM_N, complex)
    short_bins[OFDM_USED[::4]] = rng.choice([-1, 1], OFDM_USED[::4].size) * (1 + 1j)
    short = np.fft.ifft(short_bins)[:SHORT_PERIOD]
    short = np.tile(short, SHORT_REPEATS)

    long_bins = np.zeros(OFDM_N, complex)
    long_bins[OFDM_USED] = rng.choice([-1, 1], OFDM_USED.size)
    long_symbol = np.fft.ifft(long_bins)
    parts = [short, long_symbol[-2 * OFDM_CP:], long_symbol, long_symbol]

    bits_per = OFDM_DATA.size * int(np.log2(order))
    bits = rng.integers(0, 2, size=(symbols, bits_per))
    for index in range(symbols):
        bins = np.zeros(OFDM_N, complex)
        bins[OFDM_DATA] = qam(bits[index], order)
        bins[OFDM_PILOTS] = 1.0
        symbol = np.fft.ifft(bins)
        parts += [symbol[-OFDM_CP:], symbol]
    payload = {"bits": bits.tolist(), "long_bins": long_bins.real.astype(int).tolist()}
    return np.concatenate(parts), payload


# =============================================================================
# Single-carrier framing
# =============================================================================

SC_SPS = 4
SC_PREAMBLE = np.array([1, 1, 1, 1, 1, -1, -1, 1, 1, -1, 1, -1, 1])


def rrc_taps(sps, span, beta=0.35):
    t = np.arange(-span * sps, span * sps + 1) / sps
    taps = np.zeros_like(t)
    for index, value in enumerate(t):
        if abs(value) < 1e-12:
            taps[index] = 1 - beta + 4 * beta / np.pi
        elif abs(abs(value) - 1 / (4 * beta)) < 1e-12:
            taps[index] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                              + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
        else:
            taps[index] = (np.sin(np.pi * value * (1 - beta))
                           + 4 * beta * value * np.cos(np.pi * value * (1 + beta))) / (
                np.pi * value * (1 - (4 * beta * value) ** 2))
    return taps / np.sqrt(np.sum(taps ** 2))


def sc_frame(rng, symbols):
    """Barker-13 preamble sent twice, then QPSK payload, RRC shaped."""
    preamble = np.tile(SC_PREAMBLE, 2).astype(complex) * (1 + 1j) / np.sqrt(2)
    bits = rng.integers(0, 2, size=(symbols, 2))
    data = ((1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])) / np.sqrt(2)
    stream = np.concatenate([preamble, data])
    upsampled = np.zeros(stream.size * SC_SPS, complex)
    upsampled[::SC_SPS] = stream
    shaped = np.convolve(upsampled, rrc_taps(SC_SPS, 6))
    return shaped, {"bits": bits.tolist(), "sps": SC_SPS}


# =============================================================================
# Channel and radio
# =============================================================================

def multipath(rng, signal, taps, spread):
    """Exponential power-delay profile with random complex tap gains."""
    if taps <= 1:
        return signal
    power = np.exp(-np.arange(taps) / max(spread, 1e-9))
    gains = (rng.normal(size=taps) + 1j * rng.normal(size=taps)) * np.sqrt(power / 2)
    gains /= np.sqrt(np.sum(np.abs(gains) ** 2))
    return np.convolve(signal, gains)[:signal.size]


def impair(rng, signal, args):
    """Multipath, carrier offset, noise and clipping, in that order."""
    signal = multipath(rng, signal, args.taps, args.spread)
    if args.cfo:
        signal = signal * np.exp(2j * np.pi * args.cfo * np.arange(signal.size))
    rms = np.sqrt(np.mean(np.abs(signal) ** 2))
    if args.snr is not None:
        sigma = rms / np.sqrt(2) * 10 ** (-args.snr / 20)
        signal = signal + sigma * (rng.normal(size=signal.size) + 1j * rng.normal(size=signal.size))
    if args.clip is not None:
        limit = rms * 10 ** (args.clip / 20)
        magnitude = np.maximum(np.abs(signal), 1e-12)
        signal = np.where(magnitude > limit, signal * limit / magnitude, signal)
    return signal


def quantize(signal, level_db):
    """Scales the peak component to level_db below full scale, 12 bits."""
    peak = max(np.max(np.abs(signal.real)), np.max(np.abs(signal.imag)), 1e-12)
    scaled = signal * FULL_SCALE * 10 ** (level_db / 20) / peak
    i_values = np.clip(np.round(scaled.real), -2048, 2047).astype(int)
    q_values = np.clip(np.round(scaled.imag), -2048, 2047).astype(int)
    return i_values, q_values


def write_port(path, i_values, q_values):
    with open(path, "w") as handle:
        for i_value, q_value in zip(i_values, q_values):
            handle.write(f"{i_value & 0xFFF:03x} {q_value & 0xFFF:03x}\n")


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("kind", choices=["ofdm", "sc", "tone"])
    parser.add_argument("--out", required=True, help="folder for port files")
    parser.add_argument("--ports", type=int, default=1, help="antennas, ports 0 upwards")
    parser.add_argument("--first-port", type=int, default=0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols", type=int, default=4, help="OFDM symbols or SC symbols")
    parser.add_argument("--order", type=int, default=64, help="OFDM QAM order")
    parser.add_argument("--level", type=float, default=0.0, help="peak in dB below full scale")
    parser.add_argument("--lead", type=int, default=0, help="noise-only samples ahead")
    parser.add_argument("--snr", type=float, default=None, help="AWGN, dB")
    parser.add_argument("--cfo", type=float, default=0.0, help="carrier offset, cycles a sample")
    parser.add_argument("--taps", type=int, default=1, help="multipath taps")
    parser.add_argument("--spread", type=float, default=2.0, help="tap decay, samples")
    parser.add_argument("--clip", type=float, default=None, help="clip at dB above RMS")
    parser.add_argument("--freq", type=float, default=0.0625, help="tone, cycles a sample")
    parser.add_argument("--length", type=int, default=2048, help="tone length")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    if args.kind == "ofdm":
        frame, payload = ofdm_frame(rng, args.symbols, args.order)
    elif args.kind == "sc":
        frame, payload = sc_frame(rng, args.symbols)
    else:
        frame = np.exp(2j * np.pi * args.freq * np.arange(args.length))
        payload = {}

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for antenna in range(args.ports):
        signal = np.concatenate([np.zeros(args.lead, complex), frame])
        signal = impair(rng, signal, args)
        i_values, q_values = quantize(signal, -abs(args.level))
        write_port(out / f"port{args.first_port + antenna}.txt", i_values, q_values)

    meta = {key: value for key, value in vars(args).items() if key != "out"}
    meta["samples"] = int(frame.size + args.lead)
    meta["payload"] = payload
    (out / f"frame{args.first_port}.json").write_text(json.dumps(meta))
    return 0


if __name__ == "__main__":
    sys.exit(main())
