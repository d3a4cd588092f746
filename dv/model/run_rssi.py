#!/usr/bin/env python3
# ============================================================================
# run_rssi.py : header RSSI error of the model at sync found
# ============================================================================
"""Error of RSSI at sync found against 10 log10(Ps + Pband) on the model.

Bursts of a 4-byte payload at -25, -40 and -32 dBFS in turn (batches of
100), carrier offsets across 2.4 kHz and clock offsets across 100 ppm, after
a random stretch of noise. The error is taken before rounding (mean,
standard deviation and range) and on the header value (frames outside the
bound of the interface datasheet, section 6.4: 2 dB from 10 dB Es/N0 and 3 dB
below). --neighbour adds a 9.6 kbaud data neighbour 10 dB above the burst,
12.5 kHz away on alternate sides, to bursts without offsets.

--levels, --opposite, --length and --neighbour-rate change the neighbour
case: each burst then has its own power, drawn from the --levels range, and
--opposite gives it a carrier offset u towards its neighbour and a clock
offset within 100 ppm, while the neighbour carries u the other way from its
own channel centre, so the two carriers lie 12.5 kHz - 2u apart. --impulse
puts one impulse of that many beats, 30 dB above the burst, at a random
point of the preamble of each burst in place of the neighbour. --read-b
reads RSSI from the in-band average B at 4.8 and 2.4 kbaud, as the squelch
does, and --gain-samples and --no-gain-step change the time constant of the
gain average and drop its restart on a drop of the gain, all for comparison.
--enable instead reads noise from the enable on, with
the gain average restarted on every sample whose B is zero and, for
comparison, only at the enable.
"""

import argparse
import math
import os

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")
from multiprocessing import Pool

import numpy as np

import airframe
import channel
import demod
import run_model

LEVELS = (-25.0, -40.0, -32.0)
BATCH = 100
NEIGHBOUR_ABOVE_DB = 10.0
CLOCK_PPM = 100.0
IMPULSE_ABOVE_DB = 30.0
IMPULSE_SYMBOLS = (4.0, 28.0)    # impulse start within the preamble


def bound(esn0):
    """Header RSSI bound in dB at an Es/N0 (None: noise-free)."""
    return 2.0 if esn0 is None or esn0 >= 10.0 else 3.0


class Probe(demod.Demodulator):
    """The model with the unrounded RSSI kept in the header."""

    def symbol(self, index, mu, settle):
        before = [id(getattr(self.sync[ch], "header", None)) for ch in index]
        super().symbol(index, mu, settle)
        for k, ch in enumerate(index):
            header = getattr(self.sync[ch], "header", None)
            if header is not None and id(header) != before[k]:
                header["exact"] = float(self.rssi_exact[ch])


def neighbour_trials(rate, count, esn0, seed, case):
    """Bursts with a neighbour each, every burst at its own power."""
    rng = np.random.default_rng(seed)
    baud = channel.BAUD[rate]
    spb = channel.SAMPLE_RATE / baud
    bursts, sent = [], []
    for trial in range(count):
        side = 1 - 2 * (trial % 2)
        level = float(rng.uniform(*case["levels"]))
        u, ppm = 0.0, 0.0
        if case["opposite"] is not None:
            u = float(rng.uniform(*case["opposite"]))
            ppm = float(rng.uniform(-CLOCK_PPM, CLOCK_PPM))
        payload = rng.integers(0, 256, case["length"], dtype=np.uint8).tobytes()
        period = channel.samples_per_symbol(baud, ppm)
        start = (rng.integers(16, 200) + channel.PULSE_SPAN) * spb + rng.uniform(0, spb)
        bursts.append(channel.Burst(airframe.frame_symbols(payload), baud, start, level,
                                    side * u, ppm, rng.uniform(0, 2 * np.pi)))
        sent.append(dict(payload=payload, start=start, level=level, side=side, u=u,
                         sync_end=start + airframe.SYNC_END_SYMBOL * period))
    n = int(max(b.end() for b in bursts) + 24 * spb)
    inputs = np.empty((count, n), dtype=complex)
    for trial, burst in enumerate(bursts):
        frame = sent[trial]
        noise = channel.noise_power(frame["level"], baud, esn0) if esn0 is not None else 0.0
        adjacent, impulses = None, ()
        if case["impulse"]:
            centre = burst.centre(float(rng.uniform(*IMPULSE_SYMBOLS)))
            impulses = [(int(round(centre)), case["impulse"], frame["level"] + IMPULSE_ABOVE_DB)]
        else:
            adjacent = (channel.BAUD[case["rate"]], frame["level"] + NEIGHBOUR_ABOVE_DB,
                        frame["side"], -frame["side"] * frame["u"])
        i, q, _ = channel.synthesize(n, [burst], rng, noise, impulses, adjacent)
        inputs[trial] = i + 1j * q
    return inputs, sent


def truth_dbfs(level, rate, esn0):
    """10 log10(Ps + Pband) in dBFS, the rounding noise of the input included."""
    baud = channel.BAUD[rate]
    noise = channel.noise_power(level, baud, esn0) if esn0 is not None else 0.0
    band = (noise + 2.0 / 12.0) * 1.25 * baud / channel.SAMPLE_RATE
    return 10 * math.log10((channel.dbfs_power(level) + band) / channel.dbfs_power(0.0))


def batch(job):
    rate, count, esn0, seed, level, case, options = job
    if case is not None and case["custom"]:
        inputs, sent = neighbour_trials(rate, count, esn0, seed, case)
    else:
        offsets = run_model.centred if case is not None else run_model.spread
        adjacent = ("data", NEIGHBOUR_ABOVE_DB, 0) if case is not None else None
        inputs, sent = run_model.make_trials(rate, count, esn0, offsets, 4, seed, level=level,
                                             adjacent=adjacent)
        for frame in sent:
            frame["level"] = level
    model = Probe(count, rate, options=options)
    for k in range(inputs.shape[1]):
        model.step(inputs[:, k])
    spb = 4 << rate
    errors = []
    for trial, frame in enumerate(sent):
        hits = [f for f in model.frames[trial]
                if 0 <= f["timestamp"] - frame["sync_end"] <= 9 * spb]
        if hits:
            truth = truth_dbfs(frame["level"], rate, esn0)
            offset = frame["freq"] if "freq" in frame else frame["side"] * frame["u"]
            errors.append((hits[0]["exact"] - truth, hits[0]["rssi"] - truth, frame["level"],
                           offset, seed, trial))
    return errors, count


ENABLE_SYMBOLS = (4, 8, 11, 16, 22, 32, 64)


def enable_batch(job):
    rate, count, level, seed, restart, options = job
    rng = np.random.default_rng(seed)
    spb = 4 << rate
    n = spb * (max(ENABLE_SYMBOLS) + 1)
    sigma = math.sqrt(channel.dbfs_power(level) / 2.0)
    noise = sigma * (rng.standard_normal((count, n)) + 1j * rng.standard_normal((count, n)))
    inputs = np.clip(np.round(noise.real), -2048, 2047) + 1j * np.clip(np.round(noise.imag),
                                                                         -2048, 2047)
    model = demod.Demodulator(count, rate, options=dict(options, gain_restart=restart))
    truth = level + 10 * math.log10(1.25 * channel.BAUD[rate] / channel.SAMPLE_RATE)
    reads = {}
    for k in range(n):
        model.step(inputs[:, k])
        if (k + 1) % spb == 0 and (k + 1) // spb in ENABLE_SYMBOLS:
            reads[(k + 1) // spb] = model.rssi_exact - truth
    return [reads[m] for m in ENABLE_SYMBOLS]


def enable(args, rates, options):
    print("Rate  Noise  Restart  " + "  ".join("%5d" % m for m in ENABLE_SYMBOLS))
    for rate in rates:
        for level in (-40.0, -25.0):
            for restart in (True, False):
                errors = enable_batch((rate, args.bursts, level, 800 + rate, restart, options))
                print("%-4s  %-5g  %-7s  " % (run_model.RATE_NAMES[rate], level,
                                             "empty B" if restart else "enable") +
                      "  ".join("%+5.1f" % np.mean(e) for e in errors))


def pair(text):
    low, high = (float(v) for v in text.split(","))
    return low, high


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--bursts", type=int, default=300, help="bursts per rate and point")
    parser.add_argument("--rates", default="0,1,2")
    parser.add_argument("--esn0", default="inf,4,7,10", help="Es/N0 points in dB, inf noise-free")
    parser.add_argument("--neighbour", action="store_true")
    parser.add_argument("--levels", type=pair, help="burst power range in dBFS, LOW,HIGH")
    parser.add_argument("--opposite", type=pair,
                        help="carrier offset u towards the neighbour in Hz, LOW,HIGH")
    parser.add_argument("--length", type=int, default=4, help="payload bytes with --levels")
    parser.add_argument("--neighbour-rate", type=int, default=0, help="rate code of the neighbour")
    parser.add_argument("--impulse", type=int, default=0,
                        help="beats of an impulse in the preamble, in place of the neighbour")
    parser.add_argument("--read-b", action="store_true",
                        help="RSSI from B at 4.8 and 2.4 kbaud")
    parser.add_argument("--gain-samples", type=int,
                        help="time constant of the gain average in samples")
    parser.add_argument("--no-gain-step", action="store_true",
                        help="no restart of the gain average on a drop of the gain")
    parser.add_argument("--worst", type=int, default=0, help="list the worst frames")
    parser.add_argument("--enable", action="store_true",
                        help="mean RSSI error on noise by symbols after the enable")
    parser.add_argument("--workers", type=int, default=2)
    args = parser.parse_args()
    points = [None if p == "inf" else float(p) for p in args.esn0.split(",")]
    rates = [int(r) for r in args.rates.split(",")]
    options = dict(burst_rates=(1,)) if args.read_b else {}
    if args.gain_samples:
        options["gain_leak"] = 1.0 / args.gain_samples
    if args.no_gain_step:
        options["gain_step"] = None
    if args.enable:
        enable(args, rates, options)
        return
    case = None
    custom = (args.levels is not None or args.opposite is not None or args.length != 4
              or args.neighbour_rate != 0 or args.impulse != 0)
    if args.neighbour or custom:
        case = dict(custom=custom, levels=args.levels or (-25.0, -25.0), opposite=args.opposite,
                    length=args.length, rate=args.neighbour_rate, impulse=args.impulse)
    jobs = []
    for rate in rates:
        for esn0 in points:
            for first in range(0, args.bursts, BATCH):
                seed = 700 + 100 * rate + first + (99 if esn0 is None else int(esn0))
                level = LEVELS[(first // BATCH) % len(LEVELS)]
                jobs.append((rate, min(BATCH, args.bursts - first), esn0, seed, level, case,
                             options))
    with Pool(args.workers) as pool:
        results = iter(pool.map(batch, jobs))
    print("Rate  Es/N0  Frames      Mean   SD    Range            Bound  Outside")
    worst = []
    for rate in rates:
        for esn0 in points:
            errors, sent = [], 0
            for _ in range(0, args.bursts, BATCH):
                part, count = next(results)
                errors += part
                sent += count
            exact = np.array([e[0] for e in errors])
            header = np.array([e[1] for e in errors])
            print("%-4s  %-5s  %4d/%-4d  %+5.2f  %4.2f  %+5.2f to %+5.2f  %-5g  %d" % (
                run_model.RATE_NAMES[rate], "none" if esn0 is None else "%g" % esn0, len(exact),
                sent, exact.mean(), exact.std(), exact.min(), exact.max(), bound(esn0),
                int(np.sum(np.abs(header) > bound(esn0)))))
            worst += [(rate, esn0) + e for e in errors]
    if args.worst:
        print("Worst frames: rate, Es/N0, error before and after rounding, Ps dBFS, burst "
              "offset Hz, seed, trial")
        for w in sorted(worst, key=lambda w: -abs(w[2]))[:args.worst]:
            print("%-4s  %-5s  %+5.2f  %+5.2f  %6.2f  %+6.0f  %d  %d" % (
                run_model.RATE_NAMES[w[0]], "none" if w[1] is None else "%g" % w[1], *w[2:]))


if __name__ == "__main__":
    main()
