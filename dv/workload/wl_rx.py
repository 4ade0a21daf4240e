#!/usr/bin/env python3
# =============================================================================
# wl_rx.py : floating-point reference receivers of the workload framings
# =============================================================================

import argparse
import json
import sys
from pathlib import Path

import numpy as np

import wl_coding as coding
import wl_framing as fr

# =============================================================================
# OFDM receiver
# =============================================================================

OFDM_DETECT_DELAY = fr.SHORT_PERIOD
OFDM_DETECT_WINDOW = 64
OFDM_DETECT_LEVEL = 0.5
OFDM_DETECT_DWELL = 48
# The FFT window is placed this many samples into the prefix, so that paths
# arriving before the strongest one stay inside it.
OFDM_BACKOFF = 4


def moving_sum(values, window):
    total = np.cumsum(np.concatenate([np.zeros(1, values.dtype), values]))
    out = total[window:] - total[:-window]
    return np.concatenate([np.zeros(window - 1, values.dtype), out])


def plateau_starts(metric, level, dwell, start):
    """First index at or after start where metric stays above level for dwell samples."""
    above = metric > level
    run = 0
    for index in range(start, metric.size):
        run = run + 1 if above[index] else 0
        if run >= dwell:
            return index - dwell + 1
    return None


LONG_TIME = fr._to_time(fr.long_bins())

# Channel estimates are projected onto impulse responses of this many taps,
# which covers the prefix and the window back-off, to cut estimate noise.
OFDM_CHANNEL_TAPS = fr.CP + 8
_FIT = np.exp(-2j * np.pi * np.outer(fr.USED_BINS, np.arange(OFDM_CHANNEL_TAPS)) / fr.N)
_FIT_PROJECT = _FIT @ np.linalg.pinv(_FIT)


def _ofdm_llr(spectra, channel, noise_var, bits_per):
    combined_gain = np.sum(np.abs(channel) ** 2, axis=0)
    combined = np.sum(np.conj(channel) * spectra, axis=0) / np.maximum(combined_gain, 1e-12)
    pilots = combined[fr.PILOT_BINS]
    phase = np.angle(np.sum(pilots))
    combined *= np.exp(-1j * phase)
    weight = combined_gain / noise_var
    return coding.qam_demap(combined[fr.DATA_BINS], bits_per, weight[fr.DATA_BINS]), combined


def ofdm_decode_at(ports, detect, stats):
    """Decodes one packet whose short training plateau begins at detect."""
    antennas, total = ports.shape
    lag = OFDM_DETECT_DELAY

    # coarse carrier offset over the short training
    span = slice(detect + lag, min(detect + 160, total))
    products = ports[:, span] * np.conj(ports[:, span.start - lag:span.stop - lag])
    coarse = np.angle(np.sum(products)) / (2 * np.pi * lag)

    # timing on the long training
    first = max(detect - 64, 0)
    last = min(detect + 640, total - fr.N)
    if last <= first:
        return None
    index = np.arange(first, last + fr.N)
    rotated = ports[:, index] * np.exp(-2j * np.pi * coarse * index)
    score = np.zeros(last - first)
    template = np.conj(LONG_TIME[::-1])
    for antenna in range(antennas):
        score += np.abs(np.convolve(rotated[antenna], template, mode="valid")[:last - first]) ** 2
    peak = int(np.argmax(score))
    if peak >= fr.N and score[peak - fr.N] > 0.5 * score[peak]:
        peak -= fr.N
    long_start = first + peak - OFDM_BACKOFF

    # fine carrier offset between the two long symbols
    if long_start + 2 * fr.N + fr.SYMBOL > total:
        return None
    index = np.arange(long_start, total)
    rotated = ports[:, index] * np.exp(-2j * np.pi * coarse * index)
    one = rotated[:, :fr.N]
    two = rotated[:, fr.N:2 * fr.N]
    fine = np.angle(np.sum(two * np.conj(one))) / (2 * np.pi * fr.N)
    offset = coarse + fine
    rotated = ports[:, index] * np.exp(-2j * np.pi * offset * index)

    # channel and noise per antenna and bin
    unit = np.sqrt(fr.USED_BINS.size) / fr.N
    spectrum_one = np.fft.fft(rotated[:, :fr.N], axis=1) * unit
    spectrum_two = np.fft.fft(rotated[:, fr.N:2 * fr.N], axis=1) * unit
    reference = fr.long_bins()
    used = fr.USED_BINS
    channel = np.zeros((antennas, fr.N), complex)
    raw = (spectrum_one[:, used] + spectrum_two[:, used]) / (2 * reference[used])
    channel[:, used] = raw @ _FIT_PROJECT.T
    noise_var = np.mean(np.abs(spectrum_one[:, used] - spectrum_two[:, used]) ** 2) / 2
    noise_var = max(noise_var, 1e-9)

    def symbol(number):
        start = 2 * fr.N + number * fr.SYMBOL + fr.CP
        if start + fr.N > rotated.shape[1]:
            return None
        return np.fft.fft(rotated[:, start:start + fr.N], axis=1) * unit

    # header
    spectra = symbol(0)
    if spectra is None:
        return None
    llr, _ = _ofdm_llr(spectra, channel, noise_var, 1)
    bits = coding.viterbi(coding.deinterleave(llr)[:2 * fr.HEADER_DECODED])
    info = bits[:fr.HEADER_INFO]
    rate = coding.bits_to_int(info[:4])
    length = coding.bits_to_int(info[4:16])
    header_ok = (coding.crc_ok(bits[:fr.HEADER_INFO + 16], coding.CRC16) and rate in fr.RATES
                 and 0 < length <= fr.MAX_LENGTH)
    result = {"detect": int(detect), "long_start": int(long_start + OFDM_BACKOFF),
              "cfo": float(offset), "header_ok": bool(header_ok)}
    if not header_ok:
        return result
    result.update(rate=rate, length=length)

    # data
    bits_per, code_rate = fr.RATES[rate]
    count = fr.ofdm_symbol_count(rate, length)
    llrs = []
    for number in range(1, count + 1):
        spectra = symbol(number)
        if spectra is None:
            result["truncated"] = True
            return result
        llr, combined = _ofdm_llr(spectra, channel, noise_var, bits_per)
        llrs.append(coding.deinterleave(llr))
        stats.setdefault("raw_llr", []).append(llr)
    info_bits = count * fr.data_bits_per_symbol(rate)
    data = coding.viterbi(coding.depuncture(np.concatenate(llrs), code_rate, info_bits), terminated=False)
    seed = coding.recover_seed(data[:7])
    data = data ^ coding.scrambler_sequence(seed, data.size)
    body = data[fr.SERVICE_BITS:fr.SERVICE_BITS + 8 * length + 32]
    result.update(seed=seed, crc_ok=bool(coding.crc_ok(body, coding.CRC32)),
                  payload=coding.bits_to_bytes(body[:8 * length]).tobytes().hex(),
                  end=int(long_start + OFDM_BACKOFF + 2 * fr.N + (count + 1) * fr.SYMBOL))
    return result


def ofdm_receive(ports, stats=None):
    """Every packet found in the four port streams, in order."""
    stats = {} if stats is None else stats
    ports = np.asarray(ports, dtype=complex)
    lag = OFDM_DETECT_DELAY
    products = np.zeros(ports.shape[1], complex)
    power = np.zeros(ports.shape[1])
    products[lag:] = np.sum(ports[:, lag:] * np.conj(ports[:, :-lag]), axis=0)
    power[lag:] = np.sum(np.abs(ports[:, :-lag]) ** 2, axis=0)
    correlation = moving_sum(products, OFDM_DETECT_WINDOW)
    energy = moving_sum(power, OFDM_DETECT_WINDOW)
    metric = np.abs(correlation) / np.maximum(energy, 1e-12)

    found = []
    position = 0
    while True:
        detect = plateau_starts(metric, OFDM_DETECT_LEVEL, OFDM_DETECT_DWELL, position)
        if detect is None:
            break
        packet = ofdm_decode_at(ports, detect, stats)
        if packet is None:
            break
        found.append(packet)
        if packet.get("header_ok") and not packet.get("truncated"):
            position = packet["end"]
        else:
            position = detect + fr.SHORT_PERIOD * fr.SHORT_REPEATS
    return found


# =============================================================================
# Narrowband receiver
# =============================================================================

NB_DETECT_DELAY = fr.NB_PATTERN.size * fr.NB_SPS
NB_DETECT_WINDOW = 32
NB_DETECT_LEVEL = 0.6
NB_DETECT_DWELL = 16
NB_TRACK_GAIN = 0.05


def nb_symbols(samples, first, count):
    start = first
    stop = start + count * fr.NB_SPS
    if stop > samples.size:
        return None
    return samples[start:stop].reshape(-1, fr.NB_SPS).sum(axis=1) / fr.NB_SPS


def _track(symbols, bits_per):
    """First-order decision-directed phase tracking."""
    phase = 0.0
    out = np.empty_like(symbols)
    reference = coding.qam_map(np.zeros(bits_per, np.uint8), bits_per)[0]
    for index, value in enumerate(symbols):
        value = value * np.exp(-1j * phase)
        out[index] = value
        if bits_per == 1:
            decided = np.sign(value.real) or 1.0
        else:
            decided = (np.sign(value.real) + 1j * np.sign(value.imag)) * abs(reference.real)
        phase += NB_TRACK_GAIN * np.angle(value * np.conj(decided))
    return out


def nb_decode_at(samples, detect):
    lag = NB_DETECT_DELAY
    preamble = fr.NB_PATTERN.size * fr.NB_PREAMBLE_REPEATS * fr.NB_SPS
    span = slice(detect + lag, min(detect + preamble - lag, samples.size))
    coarse = np.angle(np.sum(samples[span] * np.conj(samples[span.start - lag:span.stop - lag]))) / (2 * np.pi * lag)
    index = np.arange(samples.size)
    rotated = samples * np.exp(-2j * np.pi * coarse * index)

    # sync word
    template = np.repeat(fr.NB_SYNC, fr.NB_SPS)
    first = detect
    last = min(detect + preamble + 2 * template.size, samples.size - template.size)
    if last <= first:
        return None
    correlation = np.correlate(rotated[first:last + template.size], template, mode="valid")
    peak = int(np.argmax(np.abs(correlation)))
    sync = first + peak
    phase = np.angle(correlation[peak])
    rotated = rotated * np.exp(-1j * phase)
    noise_var = max(np.var(np.abs(rotated[sync:sync + template.size])), 1e-6)
    result = {"detect": int(detect), "sync": int(sync), "cfo": float(coarse)}

    # header
    header_start = sync + template.size
    symbols = nb_symbols(rotated, header_start, 2 * fr.NB_HEADER_BITS)
    if symbols is None:
        return None
    symbols = _track(symbols, 1)
    bits = coding.viterbi(coding.qam_demap(symbols, 1, 1 / noise_var))
    length = coding.bits_to_int(bits[:8])
    result["header_ok"] = bool(coding.crc_ok(bits[:16], coding.CRC8) and length > 0)
    if not result["header_ok"]:
        return result
    result["length"] = length

    # payload
    info = 8 * length + 16 + fr.TAIL_BITS
    data_start = header_start + 2 * fr.NB_HEADER_BITS * fr.NB_SPS
    symbols = nb_symbols(rotated, data_start, info)
    if symbols is None:
        result["truncated"] = True
        return result
    symbols = _track(symbols, 2)
    bits = coding.viterbi(coding.qam_demap(symbols, 2, 1 / noise_var))
    body = bits[:8 * length + 16]
    result.update(crc_ok=bool(coding.crc_ok(body, coding.CRC16)),
                  payload=coding.bits_to_bytes(body[:8 * length]).tobytes().hex(),
                  end=int(data_start + info * fr.NB_SPS))
    return result


def nb_receive(samples):
    samples = np.asarray(samples, dtype=complex)
    lag = NB_DETECT_DELAY
    products = np.zeros(samples.size, complex)
    power = np.zeros(samples.size)
    products[lag:] = samples[lag:] * np.conj(samples[:-lag])
    power[lag:] = np.abs(samples[:-lag]) ** 2
    metric = np.abs(moving_sum(products, NB_DETECT_WINDOW)) / np.maximum(moving_sum(power, NB_DETECT_WINDOW), 1e-12)

    found = []
    position = 0
    while True:
        detect = plateau_starts(metric, NB_DETECT_LEVEL, NB_DETECT_DWELL, position)
        if detect is None:
            break
        burst = nb_decode_at(samples, max(detect - NB_DETECT_WINDOW, 0))
        if burst is None:
            break
        found.append(burst)
        if burst.get("header_ok") and not burst.get("truncated"):
            position = burst["end"]
        else:
            position = detect + fr.NB_PATTERN.size * fr.NB_PREAMBLE_REPEATS * fr.NB_SPS
    return found


# =============================================================================
# Scoring against the truth
# =============================================================================


def score(truth_events, found):
    """Payloads delivered with a good CRC, matched to the transmitted ones."""
    delivered = [f["payload"] for f in found if f.get("crc_ok")]
    sent = [e["payload"] for e in truth_events]
    matched = sum(1 for payload in sent if payload in delivered)
    wrong = sum(1 for payload in delivered if payload not in sent)
    return {"sent": len(sent), "received": matched, "lost": len(sent) - matched, "wrong": wrong,
            "rejected_headers": sum(1 for f in found if not f.get("header_ok"))}


def receive_folder(folder):
    folder = Path(folder)
    truth = json.loads((folder / "truth.json").read_text())
    report = {"name": truth["name"]}
    if "ofdm" in truth:
        ports = np.array([fr.read_port(folder / f"port{a}.txt") for a in range(fr.ANTENNAS)])
        found = ofdm_receive(ports)
        report["ofdm"] = {"found": found, "score": score(truth["ofdm"]["packets"], found)}
    if "nb" in truth:
        found = nb_receive(fr.read_port(folder / "port4.txt"))
        report["nb"] = {"found": found, "score": score(truth["nb"]["bursts"], found)}
    return report


def main():
    parser = argparse.ArgumentParser(description="reference receive of a workload folder")
    parser.add_argument("folder")
    parser.add_argument("--out", help="expected-results file, default FOLDER/expected.json")
    args = parser.parse_args()
    report = receive_folder(args.folder)
    out = Path(args.out) if args.out else Path(args.folder) / "expected.json"
    out.write_text(json.dumps(report, indent=1))
    for stream in ("ofdm", "nb"):
        if stream in report:
            print(f"{report['name']} {stream}: {report[stream]['score']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
