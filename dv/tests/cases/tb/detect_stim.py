#!/usr/bin/env python3
# =============================================================================
# detect_stim.py : detector stimulus from the workload framings
# =============================================================================

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "workload"))
import wl_framing as wl  # noqa: E402

# Complex noise RMS in LSBs; packet levels are given as SNR against it
NOISE_RMS = 8.0

# Detector settings per framing and mode: delay, window, NF shift, TH_HI,
# TH_LO, GATE, dwell. Thresholds are |C| / P in units of 1/256.
SETTINGS = {
    ("ofdm", "detect"): (32, 32, 6, 192, 128, 0, 100),
    ("ofdm", "false"):  (32, 32, 6, 120, 100, 0, 12),
    ("ofdm", "gate"):   (32, 32, 9, 102, 77, 48, 48),
    ("nb", "detect"):   (16, 16, 6, 192, 128, 0, 56),
    ("nb", "false"):    (16, 16, 6, 160, 120, 0, 12),
    ("nb", "gate"):     (16, 16, 9, 102, 77, 48, 32),
}

# Firmware check: energy of CHECK_LENGTH ring words from CHECK_OFFSET past
# the trigger, which falls in the long training (OFDM) or the sync word and
# header (narrowband) of a real packet
CHECK = {"ofdm": (400, 64), "nb": (100, 64)}


# =============================================================================
# Frames
# =============================================================================


def preamble(framing):
    if framing == "ofdm":
        return wl.short_training()
    pattern = np.tile(wl.NB_PATTERN, wl.NB_PREAMBLE_REPEATS).astype(complex)
    return np.repeat(pattern, wl.NB_SPS)


def packet(framing, rng):
    if framing == "ofdm":
        payload = rng.integers(0, 256, size=40, dtype=np.uint8)
        return wl.ofdm_packet(payload, 6, int(rng.integers(1, 128)))
    payload = rng.integers(0, 256, size=6, dtype=np.uint8)
    return wl.nb_burst(payload)


def antennas(framing):
    return wl.ANTENNAS if framing == "ofdm" else 1


def level(snr_db):
    return NOISE_RMS * 10 ** (snr_db / 20)


# =============================================================================
# Detector (ak_dfe.rst section 8), to place stimulus
# =============================================================================


def detect(x, settings, gate_off=False, dwell_one=False, no_hysteresis=False):
    """Fire sample indexes for integer samples x, with the noise floor
    never held (valid up to the first fire)."""
    delay, window, shift, th_hi, th_lo, gate, dwell = settings
    if gate_off:
        gate = 0
    if dwell_one:
        dwell = 1
    if no_hysteresis:
        th_lo = th_hi
    xi = x.real.astype(np.int64)
    xq = x.imag.astype(np.int64)
    di = np.r_[np.zeros(delay, np.int64), xi[:-delay]]
    dq = np.r_[np.zeros(delay, np.int64), xq[:-delay]]
    cr = np.cumsum(xi * di + xq * dq)
    ci = np.cumsum(xq * di - xi * dq)
    p = np.cumsum(di * di + dq * dq)
    cr[window:] = cr[window:] - cr[:-window]
    ci[window:] = ci[window:] - ci[:-window]
    p[window:] = p[window:] - p[:-window]
    big = np.maximum(np.abs(cr), np.abs(ci))
    small = np.minimum(np.abs(cr), np.abs(ci))
    metric = big + small // 2
    hi = (p > 0) & (256 * metric >= th_hi * p)
    lo = (p > 0) & (256 * metric >= th_lo * p)
    fires = []
    nf = 0
    state = 0
    count = 0
    for n in range(x.size):
        open_gate = 16 * int(p[n]) > gate * nf
        nf = nf - (nf >> shift) + (int(p[n]) >> shift)
        if state == 0:
            if hi[n] and open_gate:
                count = 1
                state = 1
        elif state == 1:
            if lo[n] and open_gate:
                count += 1
            else:
                state = 0
                count = 0
        elif not lo[n]:
            state = 0
        if state == 1 and count >= max(dwell, 1):
            fires.append(n)
            state = 2
            count = 0
    return fires


# =============================================================================
# Streams
# =============================================================================


class Stream:

    def __init__(self, framing, rng):
        self.framing = framing
        self.rng = rng
        self.parts = [[] for _ in range(antennas(framing))]
        self.length = 0
        self.plan = []

    def noise(self, count):
        for part in self.parts:
            part.append(wl.noise(self.rng, count, 0.0) * NOISE_RMS)
        self.length += count

    def frame(self, kind, frame, snr_db):
        start = self.length
        for part in self.parts:
            taps = wl.multipath_taps(self.rng, 3 if self.framing == "ofdm" else 1, 1.0)
            faded = np.convolve(frame, taps)[:frame.size] * level(snr_db)
            part.append(faded + wl.noise(self.rng, frame.size, 0.0) * NOISE_RMS)
        self.length += frame.size
        self.plan.append(f"{kind} {start} {self.length} {snr_db:g}")

    def samples(self):
        ports = []
        for part in self.parts:
            signal = np.concatenate(part)
            i_values = np.clip(np.round(signal.real), -2048, 2047).astype(int)
            q_values = np.clip(np.round(signal.imag), -2048, 2047).astype(int)
            ports.append(i_values + 1j * q_values)
        return ports


def compose(args, rng):
    stream = Stream(args.framing, rng)
    short = preamble(args.framing)
    period = SETTINGS[(args.framing, args.mode)][0]
    if args.mode == "gate":
        stream.noise(2000)
        stream.frame("weak", short, args.weak)
        stream.noise(600)
        stream.plan.append(f"nf_read {stream.length - 100}")
        # Only the first packet: the estimate is held from its trigger until
        # its ring comes back, which the ports do not show
        stream.frame("packet", packet(args.framing, rng), args.snr[0])
        stream.noise(900)
    elif args.mode == "false":
        # The packet follows a false fire on noise just past the span that
        # the firmware checks, so that it arrives while the false detect is
        # being rejected
        stream.noise(2000)
        fires = detect(stream.samples()[0], SETTINGS[(args.framing, args.mode)])
        if not fires or fires[0] < 400:
            return None
        offset, length = CHECK[args.framing]
        cut = fires[0] + offset + length + args.behind
        stream.parts = [[np.concatenate(part)[:cut]] for part in stream.parts]
        stream.length = cut
        stream.plan.append(f"noise {fires[0] - 50} {fires[0] + 1} 0")
        stream.frame("packet", packet(args.framing, rng), args.snr[0])
        stream.noise(600)
        stream.frame("decoy", short, args.snr[0])
        stream.noise(800)
        stream.frame("packet", packet(args.framing, rng), args.snr[0])
        stream.noise(600)
    else:
        stream.noise(600)
        stream.frame("burst", short[:args.burst or (5 * period // 2)], 20.0)
        stream.noise(600)
        for snr_db in args.snr:
            stream.frame("packet", packet(args.framing, rng), snr_db)
            stream.noise(600)
    # The last packet's ring is held, and must run full
    stream.noise(400)
    return stream


def expected(plan, fires, short):
    """One fire in the preamble of every packet, decoy and false-fire
    region, none anywhere else"""
    regions = []
    for line in plan:
        kind, *values = line.split()
        if kind in ("packet", "decoy", "noise"):
            start = int(values[0])
            end = int(values[1]) if kind == "noise" else start + short + 32
            regions.append((start, end))
    hits = [sum(start <= fire < end for fire in fires) for start, end in regions]
    return hits == [1] * len(regions) and len(fires) == len(regions)


def build(args):
    """Draws noise and channels until the detector of the unit document
    fires as the plan needs"""
    settings = SETTINGS[(args.framing, args.mode)]
    for attempt in range(1000):
        stream = compose(args, np.random.default_rng([args.seed, attempt]))
        if stream is None:
            continue
        ports = stream.samples()
        fires = detect(ports[0], settings)
        if expected(stream.plan, fires, preamble(args.framing).size):
            return settings, stream.plan, ports, fires, attempt
    raise SystemExit(f"detect_stim: no draw of seed {args.seed} fires as planned")


def main():
    parser = argparse.ArgumentParser(description="detector stimulus from the workload framings")
    parser.add_argument("--framing", choices=["ofdm", "nb"], required=True)
    parser.add_argument("--mode", choices=["detect", "false", "gate"], default="detect")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--snr", type=lambda text: [float(v) for v in text.split(",")], default=[20.0])
    parser.add_argument("--weak", type=float, default=0.0, help="SNR of the gated preamble")
    parser.add_argument("--burst", type=int, default=0, help="samples of the short burst")
    parser.add_argument("--behind", type=int, default=16,
                        help="packet start after the checked span of a false fire")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    settings, plan, ports, fires, attempt = build(args)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    first = 0 if args.framing == "ofdm" else 4
    for index, samples in enumerate(ports):
        wl.write_port(out / f"port{first + index}.txt", samples.real.astype(int), samples.imag.astype(int))
    offset, length = CHECK[args.framing]
    energy = int(length * NOISE_RMS ** 2 * 2)
    lines = [f"framing {args.framing} {first} {len(ports)}",
             "config " + " ".join(str(v) for v in settings),
             f"check {offset} {length} {energy}"] + plan
    (out / "plan.txt").write_text("\n".join(lines) + "\n")
    print(f"detect_stim: {args.framing} {args.mode}, draw {attempt}, {ports[0].size} samples, fires at {fires}")
    print("\n".join(plan))
    return 0


if __name__ == "__main__":
    sys.exit(main())
