#!/usr/bin/env python3
# =============================================================================
# wl_selftest.py : framing and reference receiver checks
# =============================================================================

import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

import wl_coding as coding
import wl_framing as fr
import wl_rx as rx

BUILD = Path("build/workload/selftest")

# Uncoded 64-QAM BER points on a flat channel with four-antenna combining.
# The measured BER must lie between the ideal curve at the point and the
# ideal curve 2 dB lower, which covers the loss of a channel estimate from
# two training symbols.
BER_POINTS_DB = (12.0, 15.0)
BER_LOSS_DB = 2.0
BER_MIN_ERRORS = 50


def fail(text):
    print(f"FAIL {text}")
    return 1


# -----------------------------------------------------------------------------
# Coding
# -----------------------------------------------------------------------------


def check_coding():
    rng = np.random.default_rng(7)
    errors = 0
    for seed in range(1, 128):
        if coding.recover_seed(coding.scramble(np.zeros(7, np.uint8), seed)) != seed:
            errors += fail(f"seed {seed} not recovered")
    for rate in coding.PUNCTURE:
        bits = rng.integers(0, 2, 600).astype(np.uint8)
        bits[-6:] = 0
        coded = coding.puncture(coding.conv_encode(bits), rate)
        if not np.array_equal(coding.viterbi(coding.depuncture(1 - 2.0 * coded, rate, bits.size)), bits):
            errors += fail(f"rate {rate} does not decode without noise")
    for length in (200, 400, 800, 1200):
        order = coding.interleave_map(length)
        if sorted(order) != list(range(length)):
            errors += fail(f"interleaver of {length} is not a permutation")
    for spec in (coding.CRC8, coding.CRC16, coding.CRC32):
        bits = rng.integers(0, 2, 96).astype(np.uint8)
        framed = np.concatenate([bits, coding.crc_bits(bits, spec)])
        flipped = framed.copy()
        flipped[5] ^= 1
        if not coding.crc_ok(framed, spec) or coding.crc_ok(flipped, spec):
            errors += fail(f"CRC-{spec[0]} check")
    for bits_per in (1, 2, 4, 6):
        bits = rng.integers(0, 2, bits_per * 256)
        symbols = coding.qam_map(bits, bits_per)
        if abs(np.mean(np.abs(symbols) ** 2) - 1) > 0.1:
            errors += fail(f"{bits_per} bits a symbol: power {np.mean(np.abs(symbols) ** 2):.3f}")
        if np.any((coding.qam_demap(symbols, bits_per, 1.0) < 0) != bits):
            errors += fail(f"{bits_per} bits a symbol: demap differs from map")
    if np.max(np.abs(fr.short_training()[:fr.SHORT_PERIOD] - fr.short_training()[fr.SHORT_PERIOD:2 * fr.SHORT_PERIOD])) > 1e-9:
        errors += fail("short training is not periodic")
    print(f"coding: {'PASS' if not errors else 'FAIL'}")
    return errors


# -----------------------------------------------------------------------------
# Payload recovery of a case
# -----------------------------------------------------------------------------


def check_case(path):
    case = json.loads(Path(path).read_text())
    folder = BUILD / case["name"]
    truth = fr.build(case, folder)
    report = rx.receive_folder(folder)
    (folder / "expected.json").write_text(json.dumps(report, indent=1))
    errors = 0
    for stream in ("ofdm", "nb"):
        if stream not in report:
            continue
        result = report[stream]["score"]
        print(f"{case['name']} {stream}: {result}")
        if result["lost"] or result["wrong"] or not result["sent"]:
            errors += fail(f"{case['name']} {stream}: payloads lost or wrong")
        # Decoys with no gap between them are one periodic stretch to the
        # detector, so they count once.
        decoys = truth[stream].get("decoys", [])
        starts = {decoy["start"] for decoy in decoys}
        stretches = sum(1 for decoy in decoys if decoy["end"] not in starts)
        if result["rejected_headers"] < stretches:
            errors += fail(f"{case['name']} {stream}: {stretches} decoy stretches, "
                           f"{result['rejected_headers']} rejected headers")
    print(f"{case['name']}: {'PASS' if not errors else 'FAIL'}")
    return errors


# -----------------------------------------------------------------------------
# Uncoded BER against the ideal curve
# -----------------------------------------------------------------------------


def _q(value):
    return 0.5 * math.erfc(value / math.sqrt(2))


def ideal_ber_64qam(es_n0):
    """Gray 64-QAM in AWGN, first two terms of the nearest-neighbour sum."""
    order = 64
    scale = math.sqrt(3 * es_n0 / (order - 1))
    return 4 / 6 * (1 - 1 / 8) * (_q(scale) + _q(3 * scale))


def check_ber():
    errors = 0
    for snr in BER_POINTS_DB:
        case = {
            "name": f"ber_{int(snr)}db", "seed": 400 + int(snr),
            "ofdm": {"lead": 500, "tail": 400, "snr": snr, "cfo": 0.0, "taps": 1, "spread": 1.0,
                     "clip": None, "rms_dbfs": -15.0,
                     "packets": [{"rate": 6, "length": 2000}, {"rate": 6, "length": 2000}]},
        }
        folder = BUILD / case["name"]
        truth = fr.build(case, folder)
        ports = np.array([fr.read_port(folder / f"port{a}.txt") for a in range(fr.ANTENNAS)])
        stats = {}
        found = rx.ofdm_receive(ports, stats)
        sent = []
        for packet in truth["ofdm"]["packets"]:
            data = fr.ofdm_data_bits(bytes.fromhex(packet["payload"]), 6, packet["seed"])
            coded = coding.puncture(coding.conv_encode(data), (3, 4))
            per = fr.coded_bits_per_symbol(6)
            sent += [coding.interleave(coded[k * per:(k + 1) * per]) for k in range(coded.size // per)]
        decided = [(llr < 0).astype(np.uint8) for llr in stats.get("raw_llr", [])]
        if len(decided) != len(sent) or sum(1 for f in found if f.get("header_ok")) != 2:
            errors += fail(f"BER {snr} dB: {len(decided)} symbols demapped, {len(sent)} sent")
            continue
        bit_errors = int(sum(np.sum(a != b) for a, b in zip(decided, sent)))
        bits = sum(a.size for a in sent)
        measured = bit_errors / bits
        # four antennas, and the used bins carry the whole signal power
        gain = fr.ANTENNAS * fr.N / fr.USED_BINS.size
        best = ideal_ber_64qam(gain * 10 ** (snr / 10))
        worst = ideal_ber_64qam(gain * 10 ** ((snr - BER_LOSS_DB) / 10))
        verdict = best <= measured <= worst and bit_errors >= BER_MIN_ERRORS
        print(f"BER at {snr:.0f} dB per antenna: {measured:.2e} ({bit_errors} of {bits}), "
              f"ideal {best:.2e}, 2 dB loss {worst:.2e}: {'PASS' if verdict else 'FAIL'}")
        errors += 0 if verdict else 1
    return errors


def main():
    parser = argparse.ArgumentParser(description="workload framing checks")
    parser.add_argument("check", choices=["coding", "case", "ber"])
    parser.add_argument("cases", nargs="*")
    args = parser.parse_args()
    if args.check == "coding":
        errors = check_coding()
    elif args.check == "ber":
        errors = check_ber()
    else:
        if not args.cases:
            return fail("no case named")
        errors = sum(check_case(path) for path in args.cases)
    print(f"TEST RESULT: {'PASS' if not errors else 'FAIL'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
