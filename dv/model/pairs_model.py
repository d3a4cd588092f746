#!/usr/bin/env python3
# ============================================================================
# pairs_model.py : bursts behind a burst that starts no frame
# ============================================================================
"""Pairs of bursts on one channel, measured with the reference model.

The first burst of a pair starts no frame, or a frame that is delivered, and
the second is a good frame with a 4-byte payload at its own carrier and clock
offsets. A pair counts as delivered when the second frame is received with
its payload and a good CRC. The model runs as designed and with the settled
search bounds of the frame synchronizer turned off.
"""

import argparse
import os

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np

import airframe
import channel
import demod

RATE_NAMES = {0: "9.6", 1: "4.8", 2: "2.4"}
CONFIGS = [("As designed", {}), ("Bounds off", dict(settled_timeout=False))]
FIRST_SYMBOL = 40                # first preamble symbol of the first burst


def bits_of(value, count):
    return [(value >> (count - 1 - k)) & 1 for k in range(count)]


def first_burst(kind, rng):
    """Symbols of the first burst of a pair."""
    preamble = [1, 0] * (airframe.PREAMBLE_SYMBOLS // 2)
    if kind == "sync_word":
        data = np.unpackbits(rng.integers(0, 256, 6, dtype=np.uint8)).tolist()
        return airframe.bits_to_symbols(preamble + bits_of(0x22DB, 16) + data)
    if kind == "two_errors":
        word = airframe.SYNC_WORD ^ (1 << int(rng.integers(0, 8))) ^ (1 << int(rng.integers(8, 16)))
        data = np.unpackbits(rng.integers(0, 256, 6, dtype=np.uint8)).tolist()
        return airframe.bits_to_symbols(preamble + bits_of(word, 16) + data)
    if kind == "none":
        return np.zeros(1)
    if kind == "length":
        return airframe.frame_symbols(rng.integers(0, 256, 32, dtype=np.uint8).tobytes(),
                                      length=0xA0)
    return airframe.frame_symbols(rng.integers(0, 256, 4, dtype=np.uint8).tobytes())


# Case: first burst, gap in symbols from its last symbol to the first of the
# second, levels in dBFS, noise (level and Es/N0 in dB, or None) and SQ_LEVEL
CASES = [
    ("Sync word 0x22DB", "sync_word", (10, 50), -30.0, -30.0, (-30.0, 20.0), None),
    ("Length 0xA0", "length", (10, 50), -30.0, -30.0, (-30.0, 20.0), None),
    ("Under the squelch", "good", (20, 60), -45.0, -25.0, (-30.0, 20.0), 35),
    ("Two sync errors, no noise", "two_errors", (40, 40), -30.0, -30.0, None, None),
    ("Delivered frame", "good", (23, 23), -30.0, -30.0, (-30.0, 28.8), None),
    ("None, no noise", "none", (40, 40), -30.0, -30.0, None, None),
]


def make_pairs(case, rate, count, seed):
    _, kind, gap, level1, level2, noise, _ = case
    rng = np.random.default_rng(seed)
    baud = channel.BAUD[rate]
    spb = channel.SAMPLE_RATE / baud
    pairs, sent = [], []
    for _ in range(count):
        f1, f2 = rng.uniform(-2400.0, 2400.0, 2)
        ppm1, ppm2 = rng.uniform(-100.0, 100.0, 2)
        symbols = first_burst(kind, rng)
        start = (FIRST_SYMBOL + channel.PULSE_SPAN) * spb + rng.uniform(0, spb)
        first = channel.Burst(symbols, baud, start, level1, f1, ppm1, rng.uniform(0, 2 * np.pi))
        payload = rng.integers(0, 256, 4, dtype=np.uint8).tobytes()
        start = first.centre(len(symbols) - 1) + rng.uniform(*gap) * spb
        second = channel.Burst(airframe.frame_symbols(payload), baud, start, level2, f2, ppm2,
                               rng.uniform(0, 2 * np.pi))
        pairs.append((first, second))
        sent.append(dict(payload=payload, sync_end=second.centre(airframe.SYNC_END_SYMBOL)))
    n = int(max(second.end() for _, second in pairs) + 40 * spb)
    power = 0.0 if noise is None else channel.noise_power(noise[0], baud, noise[1])
    inputs = np.empty((count, n), dtype=complex)
    for k, bursts in enumerate(pairs):
        i, q, _ = channel.synthesize(n, list(bursts), rng, power)
        inputs[k] = i + 1j * q
    return inputs, sent


def measure(case, rate, count, seed, options):
    inputs, sent = make_pairs(case, rate, count, seed)
    params = None if case[6] is None else dict(sq_level=case[6])
    model = demod.Demodulator(count, rate, params=params, options=options)
    for k in range(inputs.shape[1]):
        model.step(inputs[:, k])
    spb = 4 << rate
    snr = []
    for k, frame in enumerate(sent):
        hits = [f for f in model.frames[k] if 0 <= f["timestamp"] - frame["sync_end"] <= 9 * spb
                and f["payload"] == frame["payload"] and not f["crc_err"]]
        if hits:
            snr.append(hits[0]["snr"])
    return len(snr), snr


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--pairs", type=int, default=200, help="pairs per case and rate")
    parser.add_argument("--only", default="", help="cases whose name starts with this")
    args = parser.parse_args()
    print("%-26s %-4s %6s  %s" % ("Case", "Rate", "Pairs", "  ".join(
        "%s: delivered, lowest SNR" % name for name, _ in CONFIGS)))
    for number, case in enumerate(CASES):
        if not case[0].startswith(args.only):
            continue
        for rate in (0, 1, 2):
            cells = []
            for _, options in CONFIGS:
                got, snr = measure(case, rate, args.pairs, 700 + 10 * number + rate, options)
                cells.append("%5.1f %%, %5.1f dB" % (100.0 * got / args.pairs,
                                                     min(snr) if snr else np.nan))
            print("%-26s %-4s %6d  %s" % (case[0], RATE_NAMES[rate], args.pairs,
                                          "  ".join(cells)), flush=True)


if __name__ == "__main__":
    main()
