#!/usr/bin/env python3
# =============================================================================
# gen_burst_taps.py : prints the RSSI band limit and its offsets
# =============================================================================
"""Print the taps of the RSSI band limit, its response and its offsets C.

The band limit is that of the demodulation algorithm, section 3.4: 33
symmetric taps over the decimator output and the line row at 4 samples per
symbol, a least-squares fit to one up to PASS_EDGE and to zero from
STOP_EDGE of the symbol rate, the stop band weighted STOP_WEIGHT times the
pass band. The taps are scaled to a sum of TAP_SUM and rounded, and the
centre tap takes up the rounding so that the sum stays exact.

C is the mean power gain of the band limit, behind the decimator of each
rate, on what the band average holds at sync found: the RRC-shaped preamble
tail, sync word and first data symbols, weighted by the leak of the average
up to SYNC_FOUND_SYMBOLS after the centre of the last sync symbol. It is
printed in 1/256 dB and as the offset of the RSSI formula, 19265 plus the
gain.
"""

import argparse

import numpy as np
from scipy import signal

from gen_filter_coeffs import rrc

TAPS = 33
TAP_SUM = 256
PASS_EDGE = 0.5
STOP_EDGE = 0.7
STOP_WEIGHT = 10.0
SPS = 4
ROLL_OFF = 0.25
PULSE_SPAN = 12
PREAMBLE_SYMBOLS = 32
SYNC_WORD = 0x2DD4
SYNC_BITS = 16
DATA_SYMBOLS = 40
LEAK = 1.0 / 64.0
SYNC_FOUND_SYMBOLS = 4.5
FULL_SCALE_LOG = 19265
DECIMATIONS = (1, 2, 4)
RESPONSE_POINTS = (0.25, 0.375, 0.5, 0.55, 0.6, 0.625, 0.65, 0.7, 0.75, 0.8, 0.875, 1.0, 1.25,
                   1.5, 2.0)


def taps():
    """Integer taps, index 0 the newest sample."""
    nyquist = SPS / 2.0
    fit = signal.firls(TAPS, [0.0, PASS_EDGE, STOP_EDGE, nyquist], [1.0, 1.0, 0.0, 0.0],
                       weight=[1.0, STOP_WEIGHT], fs=SPS)
    values = np.round(fit / fit.sum() * TAP_SUM).astype(int)
    values[TAPS // 2] += TAP_SUM - values.sum()
    assert np.array_equal(values, values[::-1])
    return values


def response_db(values, f):
    """Power response in dB at f in units of the symbol rate."""
    n = np.arange(len(values))
    h = np.exp(-2j * np.pi * np.outer(np.atleast_1d(f) / SPS, n)) @ (values / float(TAP_SUM))
    return 10 * np.log10(np.maximum(np.abs(h) ** 2, 1e-30))


def frame_symbols(rng):
    preamble = np.where(np.arange(PREAMBLE_SYMBOLS) % 2 == 0, 1.0, -1.0)
    sync = np.array([1.0 if (SYNC_WORD >> (SYNC_BITS - 1 - k)) & 1 else -1.0
                     for k in range(SYNC_BITS)])
    return np.concatenate([preamble, sync, rng.choice([-1.0, 1.0], DATA_SYMBOLS)])


def sync_found_gain(values, decimation, trials=64, seed=1):
    """Mean power gain at sync found over random data and timing phases."""
    rng = np.random.default_rng(seed)
    beats = SPS * decimation
    cic = np.convolve(np.ones(decimation), np.ones(decimation)) / decimation ** 2
    band = values / float(TAP_SUM)
    gains = []
    for _ in range(trials):
        symbols = frame_symbols(rng)
        phase = rng.uniform(0.0, 1.0)
        start = (PULSE_SPAN + phase) * beats
        n = int(start + (len(symbols) + PULSE_SPAN) * beats)
        t = (np.arange(n)[None, :] - start) / beats - np.arange(len(symbols))[:, None]
        wave = (symbols[:, None] * np.vectorize(rrc)(t, ROLL_OFF) * (np.abs(t) <= PULSE_SPAN)).sum(axis=0)
        decimated = np.convolve(wave, cic)[decimation - 1:n:decimation]
        b = np.convolve(decimated, band)[:len(decimated)]
        last_sync = start + (PREAMBLE_SYMBOLS + SYNC_BITS - 1) * beats
        newest = int(np.floor((last_sync + SYNC_FOUND_SYMBOLS * beats) / decimation))
        first = int(np.ceil(start / decimation))
        held = b[first:newest + 1][::-1]
        weights = (1.0 - LEAK) ** np.arange(len(held))
        gains.append(np.sum(weights * held ** 2) / np.sum(weights))
    return float(np.mean(gains))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.parse_args()
    values = taps()
    half = TAPS // 2
    print("Taps, newest sample first (sum %d):" % values.sum())
    print("  " + ", ".join("%d" % v for v in values))
    print("Pre-added pairs x(n - k) + x(n - %d + k), k = 0 to %d, then the centre x(n - %d):"
          % (TAPS - 1, half - 1, half))
    print("  " + ", ".join("%d" % v for v in values[:half + 1]))
    print("Power response, f / Rs: dB")
    for f, r in zip(RESPONSE_POINTS, response_db(values, np.array(RESPONSE_POINTS))):
        print("  %5.3f  %+6.1f" % (f, r))
    f = np.linspace(-SPS / 2.0, SPS / 2.0, 8001)[:-1]
    power = 10.0 ** (response_db(values, f) / 10.0)
    a = np.abs(f)
    shape = np.where(a <= (1 - ROLL_OFF) / 2, 1.0, 0.0)
    roll = (a > (1 - ROLL_OFF) / 2) & (a < (1 + ROLL_OFF) / 2)
    shape[roll] = 0.5 * (1 + np.cos(np.pi / ROLL_OFF * (a[roll] - (1 - ROLL_OFF) / 2)))
    step = f[1] - f[0]
    print("Power gain on random data %+.2f dB, on the preamble tones %+.2f dB, on white noise "
          "per 1.25 Rs %+.2f dB" % (10 * np.log10(np.sum(power * shape) * step),
                                    response_db(values, 0.5)[0],
                                    10 * np.log10(np.sum(power) * step / 1.25)))
    print("Mean power gain at sync found, by decimation:")
    for decimation in DECIMATIONS:
        gain = sync_found_gain(values, decimation)
        log = int(round(2560 * np.log10(gain)))
        print("  D = %d: %+.3f dB, %d in 1/256 dB, C before the division by 64 %d" % (
            decimation, 10 * np.log10(gain), log, FULL_SCALE_LOG + log))


if __name__ == "__main__":
    main()
