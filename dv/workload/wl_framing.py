#!/usr/bin/env python3
# =============================================================================
# wl_framing.py : workload OFDM and narrowband framings with impairments
# =============================================================================

import argparse
import json
import sys
from pathlib import Path

import numpy as np

import wl_coding as coding

FULL_SCALE = 2047

# =============================================================================
# OFDM framing, 40 Msps on four antennas
# =============================================================================

N = 256
CP = 32
SYMBOL = N + CP
ANTENNAS = 4
SHORT_PERIOD = 32
SHORT_REPEATS = 8
LONG_CP = 64

# Bins in FFT order; carriers are listed from -104 up to +104
_CARRIERS = np.r_[-104:0, 1:105]
PILOT_CARRIERS = np.array([-91, -65, -39, -13, 13, 39, 65, 91])
DATA_CARRIERS = np.setdiff1d(_CARRIERS, PILOT_CARRIERS)
USED_BINS = _CARRIERS % N
PILOT_BINS = PILOT_CARRIERS % N
DATA_BINS = DATA_CARRIERS % N
SHORT_CARRIERS = _CARRIERS[_CARRIERS % (N // SHORT_PERIOD) == 0]
SHORT_BINS = SHORT_CARRIERS % N
DATA_COUNT = DATA_BINS.size   # 200

# Rate index: bits per subcarrier and code rate
RATES = {
    0: (1, (1, 2)),
    1: (2, (1, 2)),
    2: (2, (3, 4)),
    3: (4, (1, 2)),
    4: (4, (3, 4)),
    5: (6, (2, 3)),
    6: (6, (3, 4)),
}

HEADER_INFO = 16
HEADER_BITS = 100   # rate, length, CRC-16, tail and fill, coded at 1/2 in BPSK
# The data field starts with a zero service word, whose first seven bits give
# the descrambler its seed, so the payload and its CRC start on a word.
SERVICE_BITS = 32
TAIL_BITS = 6
# The 12-bit length field takes 1 to MAX_LENGTH bytes; a header with a larger
# length is no valid header.
MAX_LENGTH = 1600


def coded_bits_per_symbol(rate):
    return DATA_COUNT * RATES[rate][0]


def data_bits_per_symbol(rate):
    bits, (num, den) = RATES[rate]
    return DATA_COUNT * bits * num // den


def ofdm_symbol_count(rate, length):
    bits = SERVICE_BITS + 8 * length + 32 + TAIL_BITS
    per = data_bits_per_symbol(rate)
    return -(-bits // per)


def _fixed_qpsk(count, seed):
    bits = coding.scrambler_sequence(seed, 2 * count).reshape(-1, 2)
    return ((1 - 2.0 * bits[:, 0]) + 1j * (1 - 2.0 * bits[:, 1])) / np.sqrt(2)


def _fixed_bpsk(count, seed):
    return 1 - 2.0 * coding.scrambler_sequence(seed, count)


def _to_time(bins):
    return np.fft.ifft(bins) * N / np.sqrt(USED_BINS.size)


SHORT_VALUES = _fixed_qpsk(SHORT_BINS.size, 0x7F) * np.sqrt(USED_BINS.size / SHORT_BINS.size)
LONG_VALUES = _fixed_bpsk(USED_BINS.size, 0x2B)


def short_training():
    bins = np.zeros(N, complex)
    bins[SHORT_BINS] = SHORT_VALUES
    return np.tile(_to_time(bins)[:SHORT_PERIOD], SHORT_REPEATS)


def long_bins():
    bins = np.zeros(N, complex)
    bins[USED_BINS] = LONG_VALUES
    return bins


def long_training():
    symbol = _to_time(long_bins())
    return np.concatenate([symbol[-LONG_CP:], symbol, symbol])


PREAMBLE = np.concatenate([short_training(), long_training()])
PREAMBLE_LENGTH = PREAMBLE.size   # 832


def _symbol(data_values):
    bins = np.zeros(N, complex)
    bins[DATA_BINS] = data_values
    bins[PILOT_BINS] = 1.0
    time = _to_time(bins)
    return np.concatenate([time[-CP:], time])


def ofdm_header_bits(rate, length):
    """Rate, length, CRC-16 and tail, then a fixed pseudo-random fill.

    A zero fill would make the header symbol nearly periodic in 32 samples,
    which the preamble detector takes for a short training."""
    info = np.concatenate([coding.int_to_bits(rate, 4), coding.int_to_bits(length, 12)])
    bits = np.zeros(HEADER_BITS, dtype=np.uint8)
    bits[:HEADER_INFO] = info
    bits[HEADER_INFO:HEADER_INFO + 16] = coding.crc_bits(info, coding.CRC16)
    fill = HEADER_INFO + 16 + TAIL_BITS
    bits[fill:] = coding.scrambler_sequence(0x5D, HEADER_BITS - fill)
    return bits


HEADER_DECODED = HEADER_INFO + 16 + TAIL_BITS   # steps up to the tail


def ofdm_data_bits(payload, rate, seed):
    """Service, payload, CRC-32, tail and fill, scrambled, tail forced to zero."""
    body = coding.bytes_to_bits(payload)
    body = np.concatenate([body, coding.crc_bits(body, coding.CRC32)])
    count = ofdm_symbol_count(rate, len(payload))
    bits = np.zeros(count * data_bits_per_symbol(rate), dtype=np.uint8)
    bits[SERVICE_BITS:SERVICE_BITS + body.size] = body
    bits = coding.scramble(bits, seed)
    tail = SERVICE_BITS + body.size
    bits[tail:tail + TAIL_BITS] = 0
    return bits


def ofdm_packet(payload, rate, seed):
    """Preamble, header symbol and data symbols at unit power."""
    if not 1 <= len(payload) <= MAX_LENGTH:
        raise ValueError(f"OFDM payload of {len(payload)} bytes outside 1 to {MAX_LENGTH}")
    header = coding.interleave(coding.conv_encode(ofdm_header_bits(rate, len(payload))))
    parts = [PREAMBLE, _symbol(coding.qam_map(header, 1))]

    bits_per, code_rate = RATES[rate]
    data = ofdm_data_bits(payload, rate, seed)
    coded = coding.puncture(coding.conv_encode(data), code_rate)
    per = coded_bits_per_symbol(rate)
    for index in range(coded.size // per):
        block = coding.interleave(coded[index * per:(index + 1) * per])
        parts.append(_symbol(coding.qam_map(block, bits_per)))
    return np.concatenate(parts)


# =============================================================================
# Narrowband framing, 2 Msps on one port
# =============================================================================

NB_SPS = 2
NB_PATTERN = np.array([1, 1, 1, -1, 1, -1, -1, -1], dtype=float)
NB_PREAMBLE_REPEATS = 8
NB_SYNC_WORD = 0x6B2E91D3
NB_SYNC = 1 - 2.0 * coding.int_to_bits(NB_SYNC_WORD, 32)
NB_HEADER_BITS = 8 + 8 + TAIL_BITS
NB_GUARD = 4


def nb_header_bits(length):
    info = coding.int_to_bits(length, 8)
    return np.concatenate([info, coding.crc_bits(info, coding.CRC8), np.zeros(TAIL_BITS, np.uint8)])


def nb_payload_bits(payload):
    body = coding.bytes_to_bits(payload)
    return np.concatenate([body, coding.crc_bits(body, coding.CRC16), np.zeros(TAIL_BITS, np.uint8)])


def nb_symbol_count(length):
    preamble = NB_PATTERN.size * NB_PREAMBLE_REPEATS
    return preamble + NB_SYNC.size + 2 * NB_HEADER_BITS + (8 * length + 16 + TAIL_BITS) + NB_GUARD


def nb_burst(payload):
    """Preamble, sync word and BPSK header, then QPSK payload, held for NB_SPS samples."""
    preamble = np.tile(NB_PATTERN, NB_PREAMBLE_REPEATS).astype(complex)
    header = coding.qam_map(coding.conv_encode(nb_header_bits(len(payload))), 1)
    data = coding.qam_map(coding.conv_encode(nb_payload_bits(payload)), 2)
    symbols = np.concatenate([preamble, NB_SYNC.astype(complex), header, data, np.zeros(NB_GUARD)])
    return np.repeat(symbols, NB_SPS)


# =============================================================================
# Channel and radio
# =============================================================================


def multipath_taps(rng, taps, spread):
    if taps <= 1:
        return np.exp(2j * np.pi * rng.random()) * np.ones(1)
    power = np.exp(-np.arange(taps) / max(spread, 1e-9))
    gains = (rng.normal(size=taps) + 1j * rng.normal(size=taps)) * np.sqrt(power / 2)
    return gains / np.sqrt(np.sum(np.abs(gains) ** 2))


def noise(rng, length, snr_db):
    sigma = 10 ** (-snr_db / 20) / np.sqrt(2)
    return sigma * (rng.normal(size=length) + 1j * rng.normal(size=length))


def clip(signal, level_db):
    """Limits the magnitude at level_db above unit RMS."""
    if level_db is None:
        return signal
    limit = 10 ** (level_db / 20)
    magnitude = np.maximum(np.abs(signal), 1e-12)
    return np.where(magnitude > limit, signal * limit / magnitude, signal)


def quantize(signal, rms_dbfs):
    scaled = signal * FULL_SCALE * 10 ** (rms_dbfs / 20)
    i_values = np.clip(np.round(scaled.real), -2048, 2047).astype(int)
    q_values = np.clip(np.round(scaled.imag), -2048, 2047).astype(int)
    return i_values, q_values


def write_port(path, i_values, q_values):
    with open(path, "w") as handle:
        for i_value, q_value in zip(i_values, q_values):
            handle.write(f"{i_value & 0xFFF:03x} {q_value & 0xFFF:03x}\n")


def read_port(path):
    values = np.loadtxt(path, dtype=str, ndmin=2)
    i_values = np.array([int(v, 16) for v in values[:, 0]])
    q_values = np.array([int(v, 16) for v in values[:, 1]])
    i_values = np.where(i_values >= 2048, i_values - 4096, i_values)
    q_values = np.where(q_values >= 2048, q_values - 4096, q_values)
    return i_values + 1j * q_values


# =============================================================================
# Streams
# =============================================================================


def decoy(kind, length):
    """Signals that are not packets: a short training alone, or a tone."""
    if kind == "short":
        return short_training()
    return np.exp(2j * np.pi * 0.0371 * np.arange(length))


def ofdm_stream(rng, spec, min_total=0):
    """Packets placed after noise gaps, one channel per packet and antenna."""
    events = []
    position = int(spec["lead"])
    placed = []
    decoys = []
    for packet in spec["packets"]:
        position += int(packet.get("gap", 0))
        if "decoy" in packet:
            frame = decoy(packet["decoy"], packet.get("length", 400))
            placed.append((position, frame, packet))
            decoys.append({"start": position, "end": position + frame.size, "kind": packet["decoy"]})
            position += frame.size
            continue
        payload = rng.integers(0, 256, size=packet["length"], dtype=np.uint8)
        seed = int(rng.integers(1, 128))
        frame = ofdm_packet(payload, packet["rate"], seed) * 10 ** (packet.get("gain_db", 0.0) / 20)
        placed.append((position, frame, packet))
        events.append({
            "start": position,
            "end": position + frame.size,
            "rate": packet["rate"],
            "length": packet["length"],
            "seed": seed,
            "symbols": ofdm_symbol_count(packet["rate"], packet["length"]),
            "payload": payload.tobytes().hex(),
        })
        position += frame.size
    total = max(position + int(spec["tail"]), min_total)

    ports = []
    for _ in range(ANTENNAS):
        signal = np.zeros(total, complex)
        taps = None
        for start, frame, packet in placed:
            # same_channel keeps the channel of the frame before, as for
            # frames of one transmitter with no gap between them
            if taps is None or not packet.get("same_channel"):
                taps = multipath_taps(rng, packet.get("taps", spec["taps"]), spec["spread"])
            faded = np.convolve(frame, taps)[:frame.size]
            signal[start:start + frame.size] += faded
        signal *= np.exp(2j * np.pi * spec["cfo"] * np.arange(total))
        signal += noise(rng, total, spec["snr"])
        signal = clip(signal, spec.get("clip"))
        ports.append(quantize(signal, spec["rms_dbfs"]))
    return ports, events, decoys, total


def nb_samples_needed(spec):
    bursts = spec.get("bursts", [])
    return int(spec["lead"]) + sum(int(b.get("gap", 0)) + NB_SPS * nb_symbol_count(b["length"]) for b in bursts) + 100


def nb_stream(rng, spec, total):
    events = []
    position = int(spec["lead"])
    signal = np.zeros(total, complex)
    for burst in spec["bursts"]:
        position += int(burst.get("gap", 0))
        payload = rng.integers(0, 256, size=burst["length"], dtype=np.uint8)
        frame = nb_burst(payload)
        if position + frame.size > total:
            break
        gain = multipath_taps(rng, 1, 1.0)[0]
        signal[position:position + frame.size] += gain * frame
        events.append({
            "start": position,
            "end": position + frame.size,
            "length": burst["length"],
            "payload": payload.tobytes().hex(),
        })
        position += frame.size
    signal *= np.exp(2j * np.pi * spec["cfo"] * np.arange(total))
    signal += noise(rng, total, spec["snr"])
    signal = clip(signal, spec.get("clip"))
    return quantize(signal, spec["rms_dbfs"]), events


# Controller cycles per sample at 360 MHz
OFDM_CYCLES = 9
NB_CYCLES = 180


def build(case, out):
    """Writes port0..port3 (OFDM), port4 (narrowband) and truth.json."""
    rng = np.random.default_rng(case["seed"])
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    truth = {"name": case["name"], "seed": case["seed"]}

    # both streams cover the same time
    nb_needed = nb_samples_needed(case["nb"]) if "nb" in case else 0
    ofdm_total = 0
    if "ofdm" in case:
        ports, events, decoys, ofdm_total = ofdm_stream(rng, case["ofdm"], nb_needed * NB_CYCLES // OFDM_CYCLES)
        for antenna, (i_values, q_values) in enumerate(ports):
            write_port(out / f"port{antenna}.txt", i_values, q_values)
        truth["ofdm"] = {"samples": ofdm_total, "packets": events, "decoys": decoys, "spec": case["ofdm"]}

    if "nb" in case:
        nb_total = max(-(-ofdm_total * OFDM_CYCLES // NB_CYCLES), nb_needed)
        (i_values, q_values), events = nb_stream(rng, case["nb"], nb_total)
        write_port(out / "port4.txt", i_values, q_values)
        truth["nb"] = {"samples": nb_total, "bursts": events, "spec": case["nb"]}

    (out / "truth.json").write_text(json.dumps(truth, indent=1))
    return truth


# =============================================================================
# Seeded workload cases
# =============================================================================


def seed_case(number):
    """The combined workload case of one numbered seed."""
    rng = np.random.default_rng(0x574C0000 + number)
    packets = []
    for index in range(int(rng.integers(2, 5))):
        if rng.random() < 0.15:
            packets.append({"decoy": "short" if rng.random() < 0.5 else "tone", "length": 400,
                            "gap": int(rng.integers(200, 1000))})
        gap = 0 if rng.random() < 0.6 else int(rng.integers(200, 3000))
        rate = 6 if rng.random() < 0.7 else int(rng.integers(0, 7))
        packets.append({"rate": rate, "length": int(rng.integers(40, 600)), "gap": gap})
    bursts = [{"length": int(rng.integers(4, 25)), "gap": int(rng.integers(50, 400))}
              for _ in range(int(rng.integers(1, 3)))]
    return {
        "name": f"wl_seed_{number:03d}",
        "seed": number,
        "ofdm": {
            "lead": int(rng.integers(300, 2000)), "tail": 600, "packets": packets,
            "snr": 30.0, "cfo": float(rng.uniform(-1e-3, 1e-3)), "taps": int(rng.integers(1, 7)),
            "spread": 2.0, "clip": 9.0 if rng.random() < 0.3 else None, "rms_dbfs": -15.0,
        },
        "nb": {
            "lead": int(rng.integers(100, 400)), "bursts": bursts,
            "snr": 15.0, "cfo": float(rng.uniform(-3e-3, 3e-3)), "rms_dbfs": -15.0,
        },
    }


def load_case(path_or_seed):
    if str(path_or_seed).isdigit():
        return seed_case(int(path_or_seed))
    return json.loads(Path(path_or_seed).read_text())


def main():
    parser = argparse.ArgumentParser(description="workload sample-port files")
    parser.add_argument("case", help="case file in dv/tests/cases/workload, or a seed number")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    truth = build(load_case(args.case), args.out)
    ofdm = len(truth.get("ofdm", {}).get("packets", []))
    nb = len(truth.get("nb", {}).get("bursts", []))
    print(f"{truth['name']}: {ofdm} OFDM packets, {nb} narrowband bursts")
    return 0


if __name__ == "__main__":
    sys.exit(main())
