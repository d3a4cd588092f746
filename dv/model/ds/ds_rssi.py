#!/usr/bin/env python3
# ============================================================================
# ds_rssi.py : header RSSI error of Mintaka-DS on the model's front end
# ============================================================================
"""Error of RSSI at sync found against 10 log10(Ps + Pband) for DS bursts.

The AGC, derotator and burst detector of the Mintaka-RX model at 9.6 kbaud
read spread bursts (preamble and sync word, random code, offsets across
2.4 kHz and 100 ppm) with the burst detector settings of Mintaka-DS. RSSI is
taken 24 beats after the last beat of the last sync symbol, the middle of
the TIMESTAMP bound. Pband is the input noise within 12 kHz. The error is
taken before rounding, and the last column counts the bursts whose header
RSSI would lie outside +-2 dB, averaged over the position of the true level
between two whole dB.
"""

import argparse
import math
import os
import sys

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
from multiprocessing import Pool

import numpy as np

import ds_channel

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import channel  # noqa: E402
import demod    # noqa: E402

# Burst detector of Mintaka-DS: averages of 1024 beats (B) and 256 beats (the
# gain), band-limit offset halfway between noise and the spread signal
OPTIONS = dict(sliding=dict(squelch_leak=2.0 ** -10), gain_leak=2.0 ** -8, band_gain_log=261)
READ_DELAY = 24
BAND_HZ = 12000.0
BATCH = 50


def batch(job):
    count, ebn0, level, seed, options = job
    rng = np.random.default_rng(seed)
    words = ds_channel.codes()
    noise_dbfs = level - ebn0 + 10.0 * math.log10(channel.SAMPLE_RATE / ds_channel.BAUD)
    inputs, reads = [], []
    for _ in range(count):
        x, burst = ds_channel.burst_input(
            rng, words[int(rng.integers(len(words)))], ebn0, rng.uniform(-2400.0, 2400.0),
            rng.uniform(-100.0, 100.0), lead_symbols=rng.uniform(2.0, 6.0),
            noise_dbfs=noise_dbfs, symbols=ds_channel.SYNC_END_SYMBOL + 1)
        end = burst.symbol_start(ds_channel.SYNC_END_SYMBOL + 1) - burst.chip_period() / 2
        inputs.append(x)
        reads.append(int(math.ceil(end)) + READ_DELAY)
    n = max(reads) + 1
    block = np.zeros((count, n), dtype=complex)
    for k, x in enumerate(inputs):
        block[k, :min(n, len(x))] = x[:n]
        if len(x) < n:
            noise = ds_channel.noise_power(noise_dbfs)
            tail = np.sqrt(noise / 2) * (rng.standard_normal(n - len(x))
                                         + 1j * rng.standard_normal(n - len(x)))
            block[k, len(x):] = np.round(tail.real) + 1j * np.round(tail.imag)
    model = demod.Demodulator(count, 0, options=options)
    seen = np.zeros(count)
    reads = np.array(reads)
    for k in range(n):
        model.step(block[:, k])
        hit = reads == k
        seen[hit] = model.rssi_exact[hit]
    band = (ds_channel.noise_power(noise_dbfs) + 2.0 / 12.0) * BAND_HZ / channel.SAMPLE_RATE
    truth = 10 * math.log10((channel.dbfs_power(level) + band) / channel.dbfs_power(0.0))
    return list(seen - truth)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--bursts", type=int, default=200, help="bursts per point")
    parser.add_argument("--workers", type=int, default=2)
    args = parser.parse_args()
    points = [(4.0, -45.0), (10.0, -40.7), (13.0, -35.0), (20.0, -30.0), (30.0, -25.0)]
    jobs = [(min(BATCH, args.bursts - first), ebn0, level, 900 + int(ebn0) + first, OPTIONS)
            for ebn0, level in points for first in range(0, args.bursts, BATCH)]
    with Pool(args.workers) as pool:
        results = iter(pool.map(batch, jobs))
    print("Eb/N0  Ps dBFS  Bursts  Mean   SD    Range            Outside +-2 dB")
    for ebn0, level in points:
        errors = []
        for _ in range(0, args.bursts, BATCH):
            errors += next(results)
        e = np.array(errors)
        u = np.random.default_rng(1).uniform(0.0, 1.0, (64, 1))
        outside = np.mean(np.abs(np.round(e + u) - u) > 2.0) * len(e)
        print("%-5g  %-7g  %6d  %+5.2f  %4.2f  %+5.2f to %+5.2f  %.1f" % (
            ebn0, level, len(e), e.mean(), e.std(), e.min(), e.max(), outside))


if __name__ == "__main__":
    main()
