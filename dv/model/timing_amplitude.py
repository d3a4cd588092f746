#!/usr/bin/env python3
# ============================================================================
# timing_amplitude.py : timing error amplitude against the signal level
# ============================================================================

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "unit", "fll_timing"))
import gen_vectors as unit  # noqa: E402

SYMBOLS = 80
SETTLE = 160
DELAYS = 16


def amplitude(taps, level_db, seed):
    """Largest abs(e) on the preamble over the timing offsets, NCO phase at zero."""
    rng = np.random.default_rng(seed)
    scale = 10 ** (level_db / 20)
    peak = 0
    for delay in np.arange(DELAYS) / DELAYS:
        x = unit.synth(SYMBOLS, 0.0, rng, delay=delay, preamble=SYMBOLS)
        a = np.convolve(x * scale, taps["narrow_a"])
        b = np.convolve(x * scale, taps["narrow_b"])
        state = unit.Channel()
        for k in range(len(a) - 40):
            ai, aq = unit.filter_word(a[k].real), unit.filter_word(a[k].imag)
            bi, bq = unit.filter_word(b[k].real), unit.filter_word(b[k].imag)
            error = unit.timing_error(state, (int(ai), int(aq)), (int(bi), int(bq)))
            if k >= SETTLE:
                peak = max(peak, abs(error))
    return peak


def main():
    parser = argparse.ArgumentParser(
        description="Timing error amplitude on the preamble against the level")
    parser.add_argument("--low", type=float, default=-3.0, help="lowest level, dB")
    parser.add_argument("--high", type=float, default=0.0, help="highest level, dB")
    parser.add_argument("--step", type=float, default=0.1, help="level step, dB")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    taps = unit.taps()
    levels = np.arange(args.high, args.low - 1e-9, -args.step)
    found = []
    for level in levels:
        found.append(amplitude(taps, level, args.seed))
        print("%+5.1f dB  %5d" % (level, found[-1]), flush=True)
    print("preamble: %d to %d" % (min(found), max(found)))


if __name__ == "__main__":
    main()
