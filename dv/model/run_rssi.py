#!/usr/bin/env python3
# ============================================================================
# run_rssi.py : header RSSI error of the model at sync found
# ============================================================================
"""Error of RSSI at sync found against 10 log10(Ps + Pband) on the model.

Bursts of a 4-byte payload at -25, -40 and -32 dBFS in turn (batches of
100), carrier offsets across 2.4 kHz and clock offsets across 100 ppm, after
a random stretch of noise. The error is taken before rounding (mean,
standard deviation and range) and on the header value (frames outside
+-2 dB). --neighbour adds a 9.6 kbaud data neighbour 10 dB above the burst,
12.5 kHz away, to bursts without offsets.
"""

import argparse
import math
import os

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")
from multiprocessing import Pool

import numpy as np

import channel
import demod
import run_model

LEVELS = (-25.0, -40.0, -32.0)
BATCH = 100
BOUND_DB = 2.0


class Probe(demod.Demodulator):
    """The model with the unrounded RSSI kept in the header."""

    def symbol(self, index, mu, settle):
        before = [id(getattr(self.sync[ch], "header", None)) for ch in index]
        super().symbol(index, mu, settle)
        for k, ch in enumerate(index):
            header = getattr(self.sync[ch], "header", None)
            if header is not None and id(header) != before[k]:
                header["exact"] = float(self.rssi_exact[ch])


def batch(job):
    rate, count, esn0, seed, level, neighbour = job
    offsets = run_model.centred if neighbour else run_model.spread
    adjacent = ("data", 10.0, 0) if neighbour else None
    inputs, sent = run_model.make_trials(rate, count, esn0, offsets, 4, seed, level=level,
                                         adjacent=adjacent)
    model = Probe(count, rate)
    for k in range(inputs.shape[1]):
        model.step(inputs[:, k])
    baud = channel.BAUD[rate]
    noise = channel.noise_power(level, baud, esn0) if esn0 is not None else 0.0
    band = (noise + 2.0 / 12.0) * 1.25 * baud / channel.SAMPLE_RATE
    truth = 10 * math.log10((channel.dbfs_power(level) + band) / channel.dbfs_power(0.0))
    spb = 4 << rate
    errors = []
    for trial, frame in enumerate(sent):
        hits = [f for f in model.frames[trial]
                if 0 <= f["timestamp"] - frame["sync_end"] <= 9 * spb]
        if hits:
            errors.append((hits[0]["exact"] - truth, hits[0]["rssi"] - truth))
    return errors, count


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--bursts", type=int, default=300, help="bursts per rate and point")
    parser.add_argument("--rates", default="0,1,2")
    parser.add_argument("--esn0", default="inf,4,7,10", help="Es/N0 points in dB, inf noise-free")
    parser.add_argument("--neighbour", action="store_true")
    parser.add_argument("--workers", type=int, default=2)
    args = parser.parse_args()
    points = [None if p == "inf" else float(p) for p in args.esn0.split(",")]
    rates = [int(r) for r in args.rates.split(",")]
    jobs = []
    for rate in rates:
        for esn0 in points:
            for first in range(0, args.bursts, BATCH):
                seed = 700 + 100 * rate + first + (99 if esn0 is None else int(esn0))
                level = LEVELS[(first // BATCH) % len(LEVELS)]
                jobs.append((rate, min(BATCH, args.bursts - first), esn0, seed, level,
                             args.neighbour))
    with Pool(args.workers) as pool:
        results = iter(pool.map(batch, jobs))
    print("Rate  Es/N0  Frames      Mean   SD    Range            Outside +-2 dB")
    for rate in rates:
        for esn0 in points:
            errors, sent = [], 0
            for _ in range(0, args.bursts, BATCH):
                part, count = next(results)
                errors += part
                sent += count
            exact = np.array([e[0] for e in errors])
            header = np.array([e[1] for e in errors])
            print("%-4s  %-5s  %4d/%-4d  %+5.2f  %4.2f  %+5.2f to %+5.2f  %d" % (
                run_model.RATE_NAMES[rate], "none" if esn0 is None else "%g" % esn0, len(exact),
                sent, exact.mean(), exact.std(), exact.min(), exact.max(),
                int(np.sum(np.abs(header) > BOUND_DB))))


if __name__ == "__main__":
    main()
