#!/usr/bin/env python3
# ============================================================================
# run_neighbour_snr.py : header SNR beside a strong neighbour
# ============================================================================
"""Header SNR of 9.6 kbaud bursts beside a 9.6 kbaud neighbour 10 dB above.

Bursts of a 4-byte payload at 10 dB Eb/N0 without carrier or clock offset,
after 16 to 200 symbols of noise, with a random-data neighbour 12.5 kHz
above or below behind the channelizer's filter (algorithm document, section
10.4). The burst, its noise and the neighbour are also carried apart through
the gain, derotator and filters of the channel, so the EVM of every
delivered frame splits into the neighbour's leakage through the matched
filter, the noise, and the error of the burst's own symbols (phase error in
Q, timing error and interference between symbols in I). Frames are counted
apart by whether the PLL restarted within the burst, because a PLL that no
carrier estimate restarted still averages the noise ahead of the burst.
--genie feeds the matched filter or the band-edge pair of the FLL and timing
loops from the input without the neighbour, or holds the FLL, to confirm the
split.
"""

import argparse
import os

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")
from multiprocessing import Pool

import numpy as np

import airframe
import channel
import demod
import run_model

LEVEL_DBFS = -25.0
BATCH = 50
BOUND_DB = 3.0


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

    def __init__(self, count, rate, options=None, genie=()):
        super().__init__(count, rate, options=options)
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
        phase = self.phase
        rotation = gain * np.exp(-2j * np.pi * phase / 65536.0)
        self.parts_now = parts * rotation[None, :] / 4.0
        super().step(x)

    def sample(self, x):
        self.part_line = np.roll(self.part_line, 1, axis=2)
        self.part_line[:, :, 0] = self.parts_now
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


def trials(count, seed, ebn0, above):
    rng = np.random.default_rng(seed)
    baud = channel.BAUD[0]
    spb = channel.SAMPLE_RATE / baud
    bursts, sent = [], []
    for trial in range(count):
        payload = rng.integers(0, 256, 4, dtype=np.uint8).tobytes()
        start = (rng.integers(16, 200) + channel.PULSE_SPAN) * spb + rng.uniform(0, spb)
        bursts.append(channel.Burst(airframe.frame_symbols(payload), baud, start, LEVEL_DBFS,
                                    0.0, 0.0, rng.uniform(0, 2 * np.pi)))
        sent.append(dict(payload=payload, start=start,
                         sync_end=start + airframe.SYNC_END_SYMBOL * spb))
    n = int(max(b.end() for b in bursts) + 24 * spb)
    noise = channel.noise_power(LEVEL_DBFS, baud, ebn0)
    parts = np.zeros((3, count, n), dtype=complex)
    for trial, burst in enumerate(bursts):
        parts[0, trial] = burst.waveform(n)
        parts[1, trial] = channel.complex_noise(rng, n, noise)
        if above is not None:
            parts[2, trial] = run_model.neighbour(rng, n, 0, "data", LEVEL_DBFS + above,
                                                  1 - 2 * (trial % 2))
    total = parts.sum(axis=0)
    inputs = (np.clip(np.round(total.real), -2048, 2047)
              + 1j * np.clip(np.round(total.imag), -2048, 2047))
    return inputs, parts, sent


def batch(job):
    count, seed, ebn0, above, options, genie = job
    inputs, parts, sent = trials(count, seed, ebn0, above)
    model = Probe(count, 0, options=options, genie=genie)
    for k in range(inputs.shape[1]):
        model.step(inputs[:, k], parts[:, :, k])
    spb = 4
    rows = []
    for trial, frame in enumerate(sent):
        hits = [f for f in model.frames[trial]
                if 0 <= f["timestamp"] - frame["sync_end"] <= 9 * spb]
        if not hits:
            continue
        got = hits[0]
        split = got["split"]
        # preamble, sync word, length, payload and CRC, and the filter delay
        inside = len(split) <= 8 * (got["length"] + 3) + 48 + 8
        signal = split[:, 0]
        amplitude = np.mean(np.abs(signal.real))
        sign = np.sign(signal.real)
        error = signal - sign * amplitude
        rows.append([got["snr"], np.mean(error.real ** 2) / amplitude ** 2,
                     np.mean(error.imag ** 2) / amplitude ** 2,
                     np.mean(np.abs(split[:, 1]) ** 2) / amplitude ** 2,
                     np.mean(np.abs(split[:, 2]) ** 2) / amplitude ** 2, len(split),
                     int(inside), int(got["payload"] == frame["payload"] and not got["crc_err"])])
    return rows, count


def db(x):
    return 10 * np.log10(np.maximum(x, 1e-30))


def summary(rows, ebn0):
    """Figures of the delivered frames, apart by a restart within the burst."""
    rows = np.array(rows)
    inverse = 10 ** (-ebn0 / 10)
    error = rows[:, 0] - ebn0
    inside = rows[:, 6] == 1
    outer = error[~inside]
    evm = lambda column: db(np.median(rows[inside, column]) / inverse)
    return dict(frames=len(rows), restarted=int(inside.sum()), mean=error[inside].mean(),
                worst=error[inside].min(), outside=int(np.sum(np.abs(error[inside]) > BOUND_DB)),
                others=len(outer), others_outside=int(np.sum(np.abs(outer) > BOUND_DB)),
                others_low=outer.min() if len(outer) else 0.0,
                others_high=outer.max() if len(outer) else 0.0,
                others_crc=int(np.sum(rows[~inside, 7] == 0)), leakage=evm(4), noise=evm(3),
                in_phase=evm(1), quadrature=evm(2))


def report(label, rows, sent, ebn0):
    f = summary(rows, ebn0)
    print("%-30s %3d of %3d | restarted %3d: mean %+5.2f worst %+5.2f outside %2d | "
          "not restarted %2d: outside %2d, bad CRC %d | EVM of the restarted (dB re N0): "
          "leakage %+5.1f, noise %+4.1f, I %+5.1f, Q %+5.1f" % (
              label, f["frames"], sent, f["restarted"], f["mean"], f["worst"], f["outside"],
              f["others"], f["others_outside"], f["others_crc"], f["leakage"], f["noise"],
              f["in_phase"], f["quadrature"]), flush=True)


def measure(pool, bursts, ebn0, above, options, genie, seed):
    jobs = [(min(BATCH, bursts - first), seed + first, ebn0, above, options, genie)
            for first in range(0, bursts, BATCH)]
    rows, sent = [], 0
    for part, count in pool.map(batch, jobs):
        rows += part
        sent += count
    return rows, sent


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--bursts", type=int, default=300)
    parser.add_argument("--ebn0", type=float, default=10.0)
    parser.add_argument("--seed", type=int, default=900)
    parser.add_argument("--workers", type=int, default=3)
    parser.add_argument("--genie", action="store_true")
    parser.add_argument("--narrow", action="append", default=[],
                        help="band-edge pair F0,W,GAIN to run beside the design's")
    args = parser.parse_args()
    pairs = [("Design", None)]
    for text in args.narrow:
        f0, width, gain = (float(v) for v in text.split(","))
        taps = tuple(part * 4.0 * gain for part in demod.band_edge_taps(f0, width))
        pairs.append(("Pair %s" % text, dict(narrow_taps=taps)))
    with Pool(args.workers) as pool:
        for name, options in pairs:
            cases = [("no neighbour", None, options, ()), ("neighbour", 10.0, options, ())]
            if args.genie:
                cases += [("MF clean", 10.0, options, ("mf",)),
                          ("loops clean", 10.0, options, ("loops",)),
                          ("FLL held", 10.0, dict(options or {}, fll_scale=0.0), ())]
            for label, above, case_options, genie in cases:
                rows, sent = measure(pool, args.bursts, args.ebn0, above, case_options, genie,
                                     args.seed)
                report("%s, %s" % (name, label), rows, sent, args.ebn0)


if __name__ == "__main__":
    main()
