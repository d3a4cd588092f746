#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : stimulus tables of the FLL and timing unit tests
# =============================================================================
"""Write the stimulus of the FLL and timing unit tests.

pulse_<filter>.hex holds the response of each filter of the demodulation
algorithm, section 5, to one root-raised-cosine symbol at the AGC level, as a
function of the time offset in symbols. The timing testbench builds its
filter outputs from it, for any clock offset, as sum_k s_k g(t - k).

pulse_rrc.hex holds the transmitted pulse itself at the filter input level,
for the testbench that drives the filter array.

fll_vectors.hex holds band-edge outputs for a set of carrier offsets, and
fll_expected.txt the mean of 4 Im(A conj(B)) of each case.

pullin_*.txt hold derotator input beats at 9.6 kbaud for the FLL pull-in
tests: a 32-symbol alternating preamble, then random data, at the AGC level
with a carrier offset per channel. The first line is the channel count, the
next lines the offset of each channel in frequency-word units, then one beat
per line as channel, I and Q.

Filter outputs follow the demodulation algorithm, section 5: the 12-bit
coefficients of the filter table, an input of 64 rms per component at the
AGC level, and the output gains listed there (8 for the matched filter, 4
for the narrow pair, 16 for the wide pair).
"""

import argparse
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(HERE, "..", "..", "..")
sys.path.insert(0, os.path.join(ROOT, "rtl", "gen"))
import gen_filter_coeffs as coeffs  # noqa: E402

SPS = 4
RESOLUTION = 64
SPAN = 12
PULSE_SPAN = 8
LEVEL = 64.0
PULSE_FRAC = 4
FLL_SAMPLES = 256
FLL_WARMUP = 64
FLL_SEED = 11

# Carrier offsets of the FLL cases in cycles per symbol
NARROW_OFFSETS = [-0.1, -0.05, -0.02, 0.0, 0.02, 0.05, 0.1]
WIDE_OFFSETS = [-0.5, -0.25, -0.1, 0.0, 0.1, 0.25, 0.5]

# Pull-in cases: carrier offsets in Hz per channel, noise rms per component
PULLIN_CASES = {
    "pullin_4ch.txt": ([1200.0, -1200.0, 2400.0, -2400.0], 0.0, 21),
    "pullin_1ch.txt": ([-2400.0], 0.0, 22),
    "pullin_4ch_10db.txt": ([1200.0, -1200.0, 2400.0, -2400.0], 160.0, 23),
}
PULLIN_SYMBOLS = 240
PREAMBLE = 32
AGC_LEVEL = 256.0
BEAT_RATE = 38400.0
FREQ_UNIT = BEAT_RATE / 65536.0

FILTERS = {"mf": 0, "narrow_a": 1, "wide_a": 2, "narrow_b": 3, "wide_b": 4}
GAINS = {0: 8.0, 1: 4.0, 2: 16.0, 3: 4.0, 4: 16.0}


def taps():
    table = coeffs.table()
    full = {}
    for code, _name, kind, _f0, _w in coeffs.FILTERS:
        half = table[code]
        sign = -1 if kind == "odd" else 1
        full[code] = GAINS[code] * np.array(half + [sign * v for v in half[-2::-1]], float) / 1024.0
    return full


def rrc(t):
    return np.array([coeffs.rrc(float(x), coeffs.ROLL_OFF) for x in np.atleast_1d(t)])


def pulse_amplitude():
    # Complex power 2 LEVEL^2 for a unit-energy pulse
    return math.sqrt(2.0) * LEVEL


def composite(code, tap_table):
    """g(tau) = sum_m h(m) p(tau - m / SPS), tau in 1 / RESOLUTION steps."""
    h = tap_table[code]
    tau = np.arange(-SPAN * RESOLUTION, SPAN * RESOLUTION) / RESOLUTION
    out = np.zeros(len(tau))
    for j, c in enumerate(h):
        m = j - 16
        arg = tau - m / SPS
        p = rrc(arg)
        p[np.abs(arg) > PULSE_SPAN] = 0.0
        out += c * p
    return out * pulse_amplitude()


def write_hex(path, values, width):
    mask = (1 << width) - 1
    digits = (width + 3) // 4
    with open(path, "w") as handle:
        for v in values:
            handle.write("%0*x\n" % (digits, int(v) & mask))


def synth(nsym, fo, rng):
    sym = rng.choice([-1.0, 1.0], nsym)
    n = np.arange(SPS * nsym)
    t = n / SPS
    x = np.zeros(len(n), complex)
    for k, s in enumerate(sym):
        near = np.abs(t - k) <= PULSE_SPAN
        x[near] += s * rrc(t[near] - k)
    x *= pulse_amplitude() * np.exp(2j * np.pi * fo * t)
    return x


def fll_cases(tap_table, out):
    rng = np.random.default_rng(FLL_SEED)
    rows = []
    expected = []
    nsym = (FLL_SAMPLES + FLL_WARMUP) // SPS + 2 * PULSE_SPAN
    for pair, offsets, a_code, b_code in (("narrow", NARROW_OFFSETS, 1, 3),
                                          ("wide", WIDE_OFFSETS, 2, 4)):
        for fo in offsets:
            x = synth(nsym, fo, rng)
            a = np.convolve(x, tap_table[a_code])
            b = np.convolve(x, tap_table[b_code])
            start = SPS * PULSE_SPAN + FLL_WARMUP
            a = a[start:start + FLL_SAMPLES]
            b = b[start:start + FLL_SAMPLES]
            ai, aq = np.clip(np.round(a.real), -32768, 32767), np.clip(np.round(a.imag), -32768, 32767)
            bi, bq = np.clip(np.round(b.real), -32768, 32767), np.clip(np.round(b.imag), -32768, 32767)
            error = 4.0 * (aq * bi - ai * bq)
            expected.append((pair, fo, float(np.mean(error))))
            for k in range(FLL_SAMPLES):
                word = 0
                for v in (bq[k], bi[k], aq[k], ai[k]):
                    word = (word << 16) | (int(v) & 0xFFFF)
                rows.append(word)
    with open(os.path.join(out, "fll_vectors.hex"), "w") as handle:
        for word in rows:
            handle.write("%016x\n" % word)
    with open(os.path.join(out, "fll_expected.txt"), "w") as handle:
        for pair, fo, mean in expected:
            handle.write("%d %d %.1f\n" % (1 if pair == "narrow" else 0,
                                           int(round(fo * 1000)), mean))


def pullin_beats(path, offsets, noise, seed):
    """Beats of one channel per offset, interleaved slot by slot."""
    rng = np.random.default_rng(seed)
    n = np.arange(SPS * PULLIN_SYMBOLS)
    waves = []
    for offset in offsets:
        data = rng.choice([-1.0, 1.0], PULLIN_SYMBOLS)
        data[:PREAMBLE] = [1.0 if k % 2 == 0 else -1.0 for k in range(PREAMBLE)]
        delay = rng.uniform(0.0, 1.0)
        t = n / SPS - delay
        x = np.zeros(len(n), complex)
        for k, symbol in enumerate(data):
            near = np.abs(t - k) <= PULSE_SPAN
            x[near] += symbol * rrc(t[near] - k)
        carrier = 2.0 * np.pi * offset * n / BEAT_RATE + rng.uniform(0.0, 2.0 * np.pi)
        x *= math.sqrt(2.0) * AGC_LEVEL * np.exp(1j * carrier)
        x += noise * (rng.standard_normal(len(n)) + 1j * rng.standard_normal(len(n)))
        waves.append(np.clip(np.round(x.real), -2047, 2047) + 1j * np.clip(np.round(x.imag), -2047, 2047))
    with open(path, "w") as handle:
        handle.write("%d\n" % len(offsets))
        for offset in offsets:
            handle.write("%d\n" % int(round(offset / FREQ_UNIT)))
        for k in range(len(n)):
            for channel, wave in enumerate(waves):
                handle.write("%d %d %d\n" % (channel, int(wave[k].real), int(wave[k].imag)))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=os.path.join(ROOT, "dv", "tests", "cases", "fll_timing"))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    tap_table = taps()
    for name in ("mf", "narrow_a", "narrow_b"):
        g = composite(FILTERS[name], tap_table)
        write_hex(os.path.join(args.out, "pulse_%s.hex" % name),
                  np.round(g * (1 << PULSE_FRAC)), 24)
    tau = np.arange(-SPAN * RESOLUTION, SPAN * RESOLUTION) / RESOLUTION
    p = rrc(tau)
    p[np.abs(tau) > PULSE_SPAN] = 0.0
    write_hex(os.path.join(args.out, "pulse_rrc.hex"),
              np.round(p * pulse_amplitude() * (1 << PULSE_FRAC)), 24)
    fll_cases(tap_table, args.out)
    for name, (offsets, noise, seed) in PULLIN_CASES.items():
        pullin_beats(os.path.join(args.out, name), offsets, noise, seed)


if __name__ == "__main__":
    main()
