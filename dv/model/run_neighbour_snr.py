#!/usr/bin/env python3
# ============================================================================
# run_neighbour_snr.py : header SNR and FREQ beside a strong neighbour
# ============================================================================
"""Header SNR and FREQ of bursts beside a 9.6 kbaud neighbour 10 dB above.

Each burst follows 16 to 200 symbols of noise at 10 dB Eb/N0 and has a
random-data neighbour 12.5 kHz above or below it, in turn, behind the
channelizer's filter (algorithm document, section 10.4). --case zero sends
4-byte payloads without carrier or clock offset. --case offsets sends 32-byte
payloads whose carrier lies u towards the neighbour, u random per burst from
350 to 700 Hz, with a clock offset random within 100 ppm, and a neighbour
whose carrier lies u towards the burst from its own channel centre, so the
two carriers are 12.5 kHz - 2u apart. --rate sets the rate of the burst, the
neighbour staying at 9.6 kbaud, and --levels draws Ps per burst.

The burst, its noise and the neighbour are also carried apart through the
gain, derotator, decimator and filters of the channel, so the EVM of every
delivered frame splits into the neighbour's leakage through the matched
filter, the noise, and the error of the burst's own symbols (phase error in
Q, timing error and interference between symbols in I). Frames are counted
apart by whether the PLL restarted within the burst, because a PLL that no
carrier estimate restarted still averages the noise ahead of the burst.
--genie feeds the matched filter or the band-edge pair of the FLL and timing
loops from the input without the neighbour, or holds the FLL, to confirm the
split. An SNR bound is +-2 dB for LENGTH 16 or more and --short-bound below.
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
LEVEL_DBFS = -25.0
BATCH = 50
BOUND_DB = 3.0
LONG_BOUND_DB = 2.0
LONG_LENGTH = 16
FREQ_BOUND_RS = 0.02
NEIGHBOUR_BAUD = 9600.0

# Stimulus of each case: payload bytes and whether the burst and its
# neighbour carry offsets
CASES = dict(zero=dict(length=4, offsets=False), offsets=dict(length=32, offsets=True))
OFFSET_RANGE_HZ = (350.0, 700.0)
CLOCK_RANGE_PPM = 100.0
STIMULUS = dict(case="zero", rate=0, length=None, levels=None, lead=(16, 200))


class Routed:
    """Taps whose product with the line is taken from another line."""

    __array_ufunc__ = None

    def __init__(self, owner, name, taps):
        self.owner = owner
        self.name = name
        self.taps = taps

    def __getitem__(self, k):
        return Routed(self.owner, self.name, self.taps[k])

    def __rmatmul__(self, line):
        return getattr(self.owner, self.name) @ self.taps


class Probe(demod.Demodulator):
    """The model with the parts of its input carried through its filters."""

    def __init__(self, count, rate, options=None, genie=(), gains=None, params=None):
        super().__init__(count, rate, gains=gains, params=params, options=options)
        self.part_cic = np.zeros((3, count, 2 * self.decimation - 1), dtype=complex)
        self.part_line = np.zeros((3, count, demod.TAPS), dtype=complex)
        self.part_history = np.zeros((3, count, 4), dtype=complex)
        self.clean_line = np.zeros((count, demod.TAPS), dtype=complex)
        self.collected = [[] for _ in range(count)]
        if "mf" in genie:
            self.mf_taps = Routed(self, "clean_line", self.mf_taps)
        if "loops" in genie:
            self.narrow = (Routed(self, "clean_line", self.narrow[0]),
                           Routed(self, "clean_line", self.narrow[1]))

    def step(self, x, parts):
        # the gain and derotation of this beat, taken before step() moves them
        level = self.power
        gain = np.minimum(self.p["agc_target"] / np.sqrt(np.maximum(level, 1e-30) / 2.0),
                          self.p["gain_max"])
        rotation = gain * np.exp(-2j * np.pi * self.phase / 65536.0)
        self.part_cic = np.roll(self.part_cic, 1, axis=2)
        self.part_cic[:, :, 0] = parts * rotation[None, :]
        super().step(x)

    def sample(self, x):
        self.part_line = np.roll(self.part_line, 1, axis=2)
        self.part_line[:, :, 0] = (self.part_cic @ self.weights) / 4.0
        self.clean_line = self.part_line[0] + self.part_line[1]
        mf = self.part_line @ demod.MF
        self.part_history = np.roll(self.part_history, 1, axis=2)
        self.part_history[:, :, 0] = mf
        super().sample(x)

    def symbol(self, index, mu, settle):
        h = self.part_history[:, index]
        xm1, x0, x1, x2 = h[..., 3], h[..., 2], h[..., 1], h[..., 0]
        c1 = -xm1 / 3 - x0 / 2 + x1 - x2 / 6
        c2 = xm1 / 2 - x0 + x1 / 2
        c3 = -xm1 / 6 + x0 / 2 - x1 / 2 + x2 / 6
        parts = ((c3 * mu + c2) * mu + c1) * mu + x0
        parts = parts * np.exp(-1j * self.pll_phase[index])[None, :]
        restart = (self.symbols[index] == 0) | settle
        super().symbol(index, mu, settle)
        for k, ch in enumerate(index):
            if restart[k]:
                self.collected[ch] = []
            if not settle[k]:
                self.collected[ch].append(parts[:, k])
            frames = self.frames[ch]
            if frames and "split" not in frames[-1]:
                frames[-1]["split"] = np.array(self.collected[ch])


def trials(count, seed, ebn0, above, stimulus=None):
    """Inputs of count channels, one burst each, and the parts they sum."""
    stimulus = dict(STIMULUS, **(stimulus or {}))
    case = CASES[stimulus["case"]]
    length = stimulus["length"] if stimulus["length"] is not None else case["length"]
    rng = np.random.default_rng(seed)
    baud = channel.BAUD[stimulus["rate"]]
    spb = channel.SAMPLE_RATE / baud
    bursts, sent = [], []
    for trial in range(count):
        side = 1 - 2 * (trial % 2)
        payload = rng.integers(0, 256, length, dtype=np.uint8).tobytes()
        start = (rng.integers(*stimulus["lead"]) + channel.PULSE_SPAN) * spb + rng.uniform(0, spb)
        phase = rng.uniform(0, 2 * np.pi)
        offset, ppm = 0.0, 0.0
        if case["offsets"]:
            offset = float(rng.uniform(*OFFSET_RANGE_HZ))
            ppm = float(rng.uniform(-CLOCK_RANGE_PPM, CLOCK_RANGE_PPM))
        level = LEVEL_DBFS
        if stimulus["levels"] is not None:
            level = float(rng.uniform(*stimulus["levels"]))
        burst = channel.Burst(airframe.frame_symbols(payload), baud, start, level,
                              side * offset, ppm, phase)
        bursts.append(burst)
        sent.append(dict(payload=payload, start=start, side=side, offset=offset, ppm=ppm,
                         level=level, freq=side * offset,
                         sync_end=burst.centre(airframe.SYNC_END_SYMBOL)))
    n = int(max(b.end() for b in bursts) + 24 * spb)
    parts = np.zeros((3, count, n), dtype=complex)
    for trial, (burst, frame) in enumerate(zip(bursts, sent)):
        parts[0, trial] = burst.waveform(n)
        parts[1, trial] = channel.complex_noise(
            rng, n, channel.noise_power(frame["level"], baud, ebn0))
        if above is not None:
            parts[2, trial] = channel.adjacent_channel(
                rng, n, NEIGHBOUR_BAUD, frame["level"] + above, frame["side"],
                -frame["side"] * frame["offset"])
    total = parts.sum(axis=0)
    inputs = (np.clip(np.round(total.real), -2048, 2047)
              + 1j * np.clip(np.round(total.imag), -2048, 2047))
    return inputs, parts, sent


def batch(job):
    count, seed, ebn0, above, options, genie, stimulus, gains = job
    stimulus = dict(STIMULUS, **(stimulus or {}))
    rate = stimulus["rate"]
    inputs, parts, sent = trials(count, seed, ebn0, above, stimulus)
    model = Probe(count, rate, options=options, genie=genie, gains=gains)
    for k in range(inputs.shape[1]):
        model.step(inputs[:, k], parts[:, :, k])
    spb = 4 << rate
    units = channel.SAMPLE_RATE / 65536.0
    rows = []
    for trial, frame in enumerate(sent):
        hits = [f for f in model.frames[trial]
                if 0 <= f["timestamp"] - frame["sync_end"] <= 9 * spb]
        if not hits:
            continue
        got = hits[0]
        split = got["split"]
        # preamble, sync word, length, payload and CRC, and the filter delay
        symbols = 8 * (got["length"] + 3) + 48
        inside = len(split) <= symbols + 8
        if not inside:
            # the symbols ahead of the burst do not enter its EVM split
            split = split[-symbols:]
        signal = split[:, 0]
        amplitude = np.mean(np.abs(signal.real))
        sign = np.sign(signal.real)
        error = signal - sign * amplitude
        freq_error = got["freq"] * units - frame["freq"]
        rows.append([got["snr"], np.mean(error.real ** 2) / amplitude ** 2,
                     np.mean(error.imag ** 2) / amplitude ** 2,
                     np.mean(np.abs(split[:, 1]) ** 2) / amplitude ** 2,
                     np.mean(np.abs(split[:, 2]) ** 2) / amplitude ** 2, len(got["split"]),
                     int(inside), int(got["payload"] == frame["payload"] and not got["crc_err"]),
                     got["length"], freq_error * frame["side"],
                     freq_error / channel.BAUD[rate], seed + trial, frame["level"],
                     frame["offset"], frame["ppm"]])
    return rows, count


def db(x):
    return 10 * np.log10(np.maximum(x, 1e-30))


def snr_bounds(lengths, short_bound=(-BOUND_DB, BOUND_DB)):
    """Lower and upper SNR bound of each frame by its LENGTH as delivered."""
    long = lengths >= LONG_LENGTH
    low = np.where(long, -LONG_BOUND_DB, short_bound[0])
    high = np.where(long, LONG_BOUND_DB, short_bound[1])
    return low, high


def summary(rows, ebn0, short_bound=(-BOUND_DB, BOUND_DB)):
    """Figures of the delivered frames, apart by a restart within the burst."""
    rows = np.array(rows)
    inverse = 10 ** (-ebn0 / 10)
    error = rows[:, 0] - ebn0
    low, high = snr_bounds(rows[:, 8], short_bound)
    beyond = (error < low) | (error > high)
    inside = rows[:, 6] == 1
    outer = error[~inside]
    evm = lambda column: db(np.median(rows[inside, column]) / inverse)
    toward = rows[:, 9]
    return dict(frames=len(rows), restarted=int(inside.sum()), mean=error[inside].mean(),
                worst=error[inside].min(), outside=int(np.sum(beyond[inside])),
                others=len(outer), others_outside=int(np.sum(beyond[~inside])),
                others_low=outer.min() if len(outer) else 0.0,
                others_high=outer.max() if len(outer) else 0.0,
                others_crc=int(np.sum(rows[~inside, 7] == 0)), leakage=evm(4), noise=evm(3),
                in_phase=evm(1), quadrature=evm(2), low=error.min(), high=error.max(),
                all_mean=error.mean(),
                beyond=int(beyond.sum()), freq_toward=toward.mean(), freq_low=toward.min(),
                freq_high=toward.max(),
                freq_outside=int(np.sum(np.abs(rows[:, 10]) > FREQ_BOUND_RS)))


def report(label, rows, sent, ebn0, short_bound=(-BOUND_DB, BOUND_DB)):
    f = summary(rows, ebn0, short_bound)
    print("%-30s %3d of %3d | restarted %3d: mean %+5.2f worst %+5.2f outside %2d | "
          "not restarted %2d: outside %2d, bad CRC %d | EVM of the restarted (dB re N0): "
          "leakage %+5.1f, noise %+4.1f, I %+5.1f, Q %+5.1f" % (
              label, f["frames"], sent, f["restarted"], f["mean"], f["worst"], f["outside"],
              f["others"], f["others_outside"], f["others_crc"], f["leakage"], f["noise"],
              f["in_phase"], f["quadrature"]), flush=True)
    print("%-30s SNR %+5.2f to %+5.2f dB, %d beyond the bounds | FREQ towards the neighbour "
          "%+5.1f Hz mean, %+5.1f to %+5.1f Hz, %d beyond %.2f Rs" % (
              "", f["low"], f["high"], f["beyond"], f["freq_toward"], f["freq_low"],
              f["freq_high"], f["freq_outside"], FREQ_BOUND_RS), flush=True)


def measure(pool, bursts, ebn0, above, options, genie, seed, stimulus=None, gains=None):
    jobs = [(min(BATCH, bursts - first), seed + first, ebn0, above, options, genie, stimulus,
             gains) for first in range(0, bursts, BATCH)]
    rows, sent = [], 0
    for part, count in pool.map(batch, jobs):
        rows += part
        sent += count
    return rows, sent


def literal_pairs(items):
    return {k: ast.literal_eval(v) for k, v in (item.split("=", 1) for item in items)}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--bursts", type=int, default=300)
    parser.add_argument("--ebn0", type=float, default=10.0)
    parser.add_argument("--seed", type=int, default=900)
    parser.add_argument("--workers", type=int, default=3)
    parser.add_argument("--case", choices=sorted(CASES), default="zero")
    parser.add_argument("--rate", type=int, default=0, help="rate of the burst, 0 to 2")
    parser.add_argument("--length", type=int, default=None, help="payload bytes")
    parser.add_argument("--levels", default=None, help="Ps range LOW,HIGH in dBFS")
    parser.add_argument("--lead", default="16,200", help="symbols of noise ahead of a burst")
    parser.add_argument("--short-bound", default="%g,%g" % (-BOUND_DB, BOUND_DB),
                        help="SNR bound LOW,HIGH in dB for LENGTH 0 to 15")
    parser.add_argument("--genie", action="store_true")
    parser.add_argument("--no-clean", action="store_true", help="skip the row without neighbour")
    parser.add_argument("--narrow", action="append", default=[],
                        help="band-edge pair F0,W,GAIN to run beside the design's")
    parser.add_argument("--option", action="append", default=[],
                        help="model option NAME=VALUE (Python literal)")
    parser.add_argument("--gain", action="append", default=[],
                        help="model gain NAME=VALUE (Python literal)")
    parser.add_argument("--frames-out", default=None, help="write every frame to this file")
    args = parser.parse_args()
    stimulus = dict(case=args.case, rate=args.rate, length=args.length,
                    levels=tuple(float(v) for v in args.levels.split(",")) if args.levels else None,
                    lead=tuple(int(v) for v in args.lead.split(",")))
    short_bound = tuple(float(v) for v in args.short_bound.split(","))
    base = literal_pairs(args.option) or None
    gains = literal_pairs(args.gain) or None
    pairs = [("Design", base)]
    for text in args.narrow:
        f0, width, gain = (float(v) for v in text.split(","))
        taps = tuple(part * 4.0 * gain for part in demod.band_edge_taps(f0, width))
        pairs.append(("Pair %s" % text, dict(base or {}, narrow_taps=taps)))
    out = []
    with Pool(args.workers) as pool:
        for name, options in pairs:
            cases = [] if args.no_clean else [("no neighbour", None, options, ())]
            cases.append(("neighbour", 10.0, options, ()))
            if args.genie:
                cases += [("MF clean", 10.0, options, ("mf",)),
                          ("loops clean", 10.0, options, ("loops",)),
                          ("FLL held", 10.0, dict(options or {}, fll_scale=0.0), ())]
            for label, above, case_options, genie in cases:
                rows, sent = measure(pool, args.bursts, args.ebn0, above, case_options, genie,
                                     args.seed, stimulus, gains)
                report("%s, %s" % (name, label), rows, sent, args.ebn0, short_bound)
                out += [["%s, %s" % (name, label)] + list(r) for r in rows]
    if args.frames_out:
        with open(args.frames_out, "w") as handle:
            handle.write("# row snr evm_i evm_q noise leakage symbols restarted good length "
                         "freq_toward_hz freq_rs seed level_dbfs offset_hz ppm\n")
            for r in out:
                handle.write("%s | %s\n" % (r[0], " ".join("%.4g" % v for v in r[1:])))


if __name__ == "__main__":
    main()
