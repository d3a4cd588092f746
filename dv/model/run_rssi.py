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
12.5 kHz away, to bursts without offsets. --enable instead reads noise from
the enable on, with the gain average restarted on every sample whose B is
zero and, for comparison, only at the enable.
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


ENABLE_SYMBOLS = (4, 8, 11, 16, 22, 32, 64)


def enable_batch(job):
    rate, count, level, seed, restart = job
    rng = np.random.default_rng(seed)
    spb = 4 << rate
    n = spb * (max(ENABLE_SYMBOLS) + 1)
    sigma = math.sqrt(channel.dbfs_power(level) / 2.0)
    noise = sigma * (rng.standard_normal((count, n)) + 1j * rng.standard_normal((count, n)))
    inputs = np.clip(np.round(noise.real), -2048, 2047) + 1j * np.clip(np.round(noise.imag),
                                                                         -2048, 2047)
    model = demod.Demodulator(count, rate, options=dict(gain_restart=restart))
    truth = level + 10 * math.log10(1.25 * channel.BAUD[rate] / channel.SAMPLE_RATE)
    reads = {}
    for k in range(n):
        model.step(inputs[:, k])
        if (k + 1) % spb == 0 and (k + 1) // spb in ENABLE_SYMBOLS:
            reads[(k + 1) // spb] = model.rssi_exact - truth
    return [reads[m] for m in ENABLE_SYMBOLS]


def enable(args, rates):
    print("Rate  Noise  Restart  " + "  ".join("%5d" % m for m in ENABLE_SYMBOLS))
    for rate in rates:
        for level in (-40.0, -25.0):
            for restart in (True, False):
                errors = enable_batch((rate, args.bursts, level, 800 + rate, restart))
                print("%-4s  %-5g  %-7s  " % (run_model.RATE_NAMES[rate], level,
                                             "empty B" if restart else "enable") +
                      "  ".join("%+5.1f" % np.mean(e) for e in errors))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--bursts", type=int, default=300, help="bursts per rate and point")
    parser.add_argument("--rates", default="0,1,2")
    parser.add_argument("--esn0", default="inf,4,7,10", help="Es/N0 points in dB, inf noise-free")
    parser.add_argument("--neighbour", action="store_true")
    parser.add_argument("--enable", action="store_true",
                        help="mean RSSI error on noise by symbols after the enable")
    parser.add_argument("--workers", type=int, default=2)
    args = parser.parse_args()
    points = [None if p == "inf" else float(p) for p in args.esn0.split(",")]
    rates = [int(r) for r in args.rates.split(",")]
    if args.enable:
        enable(args, rates)
        return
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
