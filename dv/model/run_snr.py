#!/usr/bin/env python3
# ============================================================================
# run_snr.py : header SNR error of the model
# ============================================================================
"""Error of the header SNR against the Es/N0 sent, on the model.

Each channel carries a train of frames at one Ps and one Es/N0, the first
at symbol 40, with carrier offsets random within 2.4 kHz and clock offsets
random within 100 ppm. --case impulse sends eight 32-byte frames per channel
at 9.6 kbaud and 15 dB Es/N0, Ps from -35 to -25 dBFS, each 30 symbols after
the previous one ends, with four impulses of 6 beats at 30 dB over Ps in each
payload from its third byte on. --case short sends frames of 0 to 4 bytes,
20 to 60 symbols apart, Ps from -40 to -20 dBFS, at every rate and at Es/N0
from 4.0 to 4.5, at 10 and from 19.5 to 20 dB. --case long sends 32-byte
frames without impulses at 4, 10 and 20 dB. The bound is +-2 dB for LENGTH 16
or more and -5 to +3 dB below, and every delivered frame counts, CRC errors
included. The input is rounded and limited to 12 bits. --previous runs the
PLL averages with outliers above 8 V, without the hold after an outlier or
of A, and without the limit of the count before sync found. --rounding runs
each job also with A and V stepped as stored (A in 1/4 LSB, V in LSB^2,
rounded to nearest) and prints how far that moves the SNR of each frame.
"""

import argparse
import ast
import os

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")
from multiprocessing import Pool

import numpy as np

import airframe
import channel
import demod

RATE_NAMES = {0: "9.6", 1: "4.8", 2: "2.4"}
FIRST_SYMBOL = 40
PAYLOAD_SYMBOL = airframe.SYNC_END_SYMBOL + 1 + 8

IMPULSE_LEVELS = (-35.0, -25.0)
IMPULSE_ESN0 = (15.0, 15.0)
IMPULSE_FRAMES = 8
IMPULSE_LENGTH = 32
IMPULSE_GAP = (30.0, 30.0)
IMPULSE_COUNT = 4
IMPULSE_BEATS = 6
IMPULSE_RISE_DB = 30.0
IMPULSE_FIRST_BYTE = 2

SHORT_LEVELS = (-40.0, -20.0)
SHORT_ESN0 = {4: (4.0, 4.5), 10: (10.0, 10.0), 20: (19.5, 20.0)}
SHORT_LENGTHS = (0, 4)
SHORT_GAP = (20.0, 60.0)

LONG_ESN0 = (4.0, 10.0, 20.0)
LONG_LENGTH = 32

STORED_LSB = (0.25, 1.0, True)

# Header SNR bounds, below and above Es/N0, by LENGTH as delivered
SNR_LONG_BYTES = 16
SNR_LONG_DB = (2.0, 2.0)
SNR_SHORT_DB = (5.0, 3.0)


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------

def frame_train(rng, rate, count, lengths, gap, level, esn0, impulses=0):
    """Input of one channel: count frames, their lengths drawn from lengths."""
    baud = channel.BAUD[rate]
    spb = channel.SAMPLE_RATE / baud
    bursts, sent, hits = [], [], []
    symbol = float(FIRST_SYMBOL)
    for index in range(count):
        freq = float(rng.uniform(-2400.0, 2400.0))
        ppm = float(rng.uniform(-100.0, 100.0))
        length = int(rng.integers(lengths[0], lengths[1] + 1))
        payload = rng.integers(0, 256, length, dtype=np.uint8).tobytes()
        symbols = airframe.frame_symbols(payload)
        burst = channel.Burst(symbols, baud, symbol * spb, level, freq, ppm,
                              float(rng.uniform(0, 2 * np.pi)))
        bursts.append(burst)
        sent.append(dict(payload=payload, sync_end=burst.centre(airframe.SYNC_END_SYMBOL)))
        first = PAYLOAD_SYMBOL + 8 * IMPULSE_FIRST_BYTE
        last = PAYLOAD_SYMBOL + 8 * length - 1
        for _ in range(impulses):
            at = int(rng.integers(first, last + 1))
            hits.append(int(np.floor(burst.centre(at) - spb / 2 + rng.uniform(0, spb))))
        end = burst.centre(len(symbols) - 1) / spb
        symbol = end + float(rng.uniform(*gap))
    n = int(symbol * spb + (channel.PULSE_SPAN + 24) * spb)
    noise = channel.noise_power(level, baud, esn0)
    x = np.zeros(n, dtype=complex)
    for burst in bursts:
        x += burst.waveform(n)
    x += channel.complex_noise(rng, n, noise)
    size = np.sqrt(channel.dbfs_power(level + IMPULSE_RISE_DB) / 2.0)
    for start in hits:
        signs = rng.choice([-1.0, 1.0], (IMPULSE_BEATS, 2))
        x[start:start + IMPULSE_BEATS] += size * (signs[:, 0] + 1j * signs[:, 1])
    full = channel.FULL_SCALE
    x = (np.clip(np.round(x.real), -full - 1, full)
         + 1j * np.clip(np.round(x.imag), -full - 1, full))
    return x, sent


def batch(job):
    case, rate, channels, frames, band, seed, options, params, count = job
    rng = np.random.default_rng(seed)
    if case == "impulse":
        lengths, gap, levels, impulses = (IMPULSE_LENGTH,) * 2, IMPULSE_GAP, IMPULSE_LEVELS, count
    elif case == "short":
        lengths, gap, levels, impulses = SHORT_LENGTHS, SHORT_GAP, SHORT_LEVELS, 0
    else:
        lengths, gap, levels, impulses = (LONG_LENGTH,) * 2, IMPULSE_GAP, SHORT_LEVELS, 0
    inputs, trains, truth = [], [], []
    for ch in range(channels):
        level = float(rng.uniform(*levels))
        esn0 = float(rng.uniform(*band))
        x, sent = frame_train(rng, rate, frames, lengths, gap, level, esn0, impulses)
        inputs.append(x)
        trains.append(sent)
        truth.append(esn0)
    n = max(len(x) for x in inputs)
    stack = np.zeros((channels, n), dtype=complex)
    for ch, x in enumerate(inputs):
        stack[ch, :len(x)] = x
    model = demod.Demodulator(channels, rate, params=params, options=options)
    for k in range(n):
        model.step(stack[:, k])
    spb = 4 << rate
    rows = []
    for ch in range(channels):
        for index, frame in enumerate(trains[ch]):
            hits = [f for f in model.frames[ch]
                    if 0 <= f["timestamp"] - frame["sync_end"] <= 9 * spb]
            if not hits:
                rows.append((ch, index, len(frame["payload"]), None, 0))
                continue
            got = hits[0]
            good = got["length"] == len(frame["payload"]) and not got["crc_err"]
            rows.append((ch, index, got["length"], got["snr"] - truth[ch], int(good)))
    return rows


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def summary(rows, sent):
    errors = np.array([r[3] for r in rows if r[3] is not None])
    lengths = np.array([r[2] for r in rows if r[3] is not None])
    if len(errors) == 0:
        return "%4d/%-4d  no frame delivered" % (0, sent)
    long_frame = lengths >= SNR_LONG_BYTES
    below = np.where(long_frame, SNR_LONG_DB[0], SNR_SHORT_DB[0])
    above = np.where(long_frame, SNR_LONG_DB[1], SNR_SHORT_DB[1])
    outside = int(np.sum((errors < -below) | (errors > above)))
    return "%4d/%-4d  %+5.2f  %4.2f  %+5.2f  %+5.2f  %d" % (
        len(errors), sent, errors.mean(), errors.std(), errors.min(), errors.max(), outside)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--case", choices=("impulse", "short", "long"), default="short")
    parser.add_argument("--runs", type=int, default=12, help="channels per rate and band")
    parser.add_argument("--frames", type=int, default=None, help="frames per channel")
    parser.add_argument("--rates", default="0,1,2")
    parser.add_argument("--bands", default="4,10,20", help="Es/N0 bands of --case short")
    parser.add_argument("--batch", type=int, default=16, help="channels per job")
    parser.add_argument("--seed", type=int, default=900)
    parser.add_argument("--workers", type=int, default=3)
    parser.add_argument("--option", action="append", default=[],
                        help="model option NAME=VALUE (Python literal)")
    parser.add_argument("--param", action="append", default=[],
                        help="model parameter NAME=VALUE (Python literal)")
    parser.add_argument("--impulses", type=int, default=IMPULSE_COUNT,
                        help="impulses per payload of --case impulse")
    parser.add_argument("--previous", action="store_true",
                        help="PLL averages with outliers above 8 V and no holds or limit")
    parser.add_argument("--rounding", action="store_true",
                        help="SNR moved by the stored widths of A and V")
    parser.add_argument("--frames-out", default=None, help="write every frame to this file")
    args = parser.parse_args()
    options = {k: ast.literal_eval(v) for k, v in (item.split("=", 1) for item in args.option)}
    params = {k: ast.literal_eval(v) for k, v in (item.split("=", 1) for item in args.param)}
    if args.previous:
        params = dict(demod.EVM_PREVIOUS, **params)

    if args.case == "impulse":
        points = [(0, IMPULSE_ESN0)]
        frames = args.frames or IMPULSE_FRAMES
    elif args.case == "short":
        points = [(rate, SHORT_ESN0[int(b)]) for rate in map(int, args.rates.split(","))
                  for b in args.bands.split(",")]
        frames = args.frames or 12
    else:
        points = [(rate, (e, e)) for rate in map(int, args.rates.split(",")) for e in LONG_ESN0]
        frames = args.frames or 4
    jobs = []
    for number, (rate, band) in enumerate(points):
        for first in range(0, args.runs, args.batch):
            jobs.append((args.case, rate, min(args.batch, args.runs - first), frames, band,
                         args.seed + 1000 * number + first, options or None, params or None,
                         args.impulses))
    with Pool(args.workers) as pool:
        results = pool.map(batch, jobs)
        if args.rounding:
            stored = [job[:7] + (dict(job[7] or {}, average_lsb=STORED_LSB), job[8])
                      for job in jobs]
            moved = []
            for exact, rounded in zip(results, pool.map(batch, stored)):
                keys = {r[:2]: r[3] for r in rounded if r[3] is not None}
                moved += [keys[r[:2]] - r[3] for r in exact
                          if r[3] is not None and r[:2] in keys]
            moved = np.array(moved)
            print("Stored widths: %d frames, SNR moved %+.4f dB on average, %.4f dB at most"
                  % (len(moved), moved.mean(), np.abs(moved).max()))
    print("Rate  Es/N0        Frames     Mean   SD    Low    High   Outside")
    out = []
    for number, (rate, band) in enumerate(points):
        rows = []
        for job, result in zip(jobs, results):
            if job[1] == rate and job[4] == band:
                rows += [(job[5],) + r for r in result]
        sent = len(rows)
        rows_plain = [r[1:] for r in rows]
        print("%-4s  %4.1f-%-4.1f  %s" % (RATE_NAMES[rate], band[0], band[1],
                                          summary(rows_plain, sent)))
        out += [(rate, band[0]) + r for r in rows]
    if args.frames_out:
        with open(args.frames_out, "w") as handle:
            for r in out:
                handle.write(" ".join(str(v) for v in r) + "\n")


if __name__ == "__main__":
    main()
