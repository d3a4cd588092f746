#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : stimulus and expected values of the FLL and timing tests
# =============================================================================
"""Write the stimulus of the FLL and timing unit tests.

pulse_<filter>.hex holds the response of each filter of the demodulation
algorithm, section 5, to one root-raised-cosine symbol at the AGC level, as a
function of the time offset in symbols. The timing testbench builds its
filter outputs from it, for any clock offset, as sum_k s_k g(t - k).

pulse_rrc.hex holds the transmitted pulse itself at the filter input level,
for the testbench that drives the filter array.

fll_vectors.hex holds narrow band-edge outputs for a set of carrier offsets,
and fll_expected.txt the rate, the offset and the mean of 4 Im(A conj(B)) of
each case.

pullin_*.txt hold derotator input beats at 9.6 kbaud for the FLL tests
behind the carrier estimate: a 32-symbol alternating preamble, then random
data, at the AGC level with a carrier offset per channel. In
pullin_neighbour.txt each channel also has a random-data neighbour at
9.6 kbaud 10 dB above the burst, 12.5 kHz above or below it in turn, behind
the channelizer's filter of the demodulation algorithm, section 10.4, and
the sum is scaled to the AGC level. The first line is
the channel count, the next lines the offset of each channel in
frequency-word units and the carrier estimate handed to the unit, in 1/16 of
a frequency-word LSB, then one beat per line as channel, I and Q.

exact_<case>.txt hold filter outputs and estimator results for several
channels, with the unit's outputs and history rows computed by the integer
formulas of the demodulation algorithm, sections 4.2, 4.4.5 and 6, one
sample per line (see EXACT_FIELDS).

Filter outputs follow the demodulation algorithm, section 5: the 12-bit
coefficients of the filter table, an input of 64 rms per component at the
AGC level, and the output gains listed there (8 for the matched filter, 4
for the narrow pair).
"""

import argparse
import math
import os
import sys

import numpy as np
from scipy import signal

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(HERE, "..", "..", "..")
sys.path.insert(0, os.path.join(ROOT, "rtl", "gen"))
import gen_filter_coeffs as coeffs  # noqa: E402

SPS = 4
TAPS_HALF = 16
RESOLUTION = 64
SPAN = 12
PULSE_SPAN = 8
LEVEL = 64.0
PULSE_FRAC = 4
FLL_SAMPLES = 256
FLL_WARMUP = 64
FLL_SEED = 11

# Filters: kind, f0, W, coefficient gain, output gain
FILTERS = {
    "mf": ("rrc", None, None, 1.0, 8.0),
    "narrow_a": ("even", 0.55, 0.35, 0.59, 4.0),
    "narrow_b": ("odd", 0.55, 0.35, 0.59, 4.0),
}

# Carrier offsets of the FLL cases in cycles per symbol, run twice with
# other data, the rate taking 9.6, 4.8 and 2.4 kbaud in turn
FLL_OFFSETS = [-0.1, -0.05, -0.02, 0.0, 0.02, 0.05, 0.1]

# Pull-in cases: carrier offsets in Hz per channel, noise rms per component
# at the burst's AGC level, seed, neighbour level over the burst in dB
PULLIN_CASES = {
    "pullin_4ch.txt": ([1200.0, -1200.0, 2400.0, -2400.0], 0.0, 21, None),
    "pullin_1ch.txt": ([-2400.0], 0.0, 22, None),
    "pullin_4ch_10db.txt": ([1200.0, -1200.0, 2400.0, -2400.0], 160.0, 23, None),
    "pullin_neighbour.txt": ([0.0, 0.0, 600.0, -600.0], 160.0, 24, 10.0),
}
CHANNEL_SPACING = 12500.0
CHANNELIZER_BANDS = [0.0, 7500.0, 11000.0, 19200.0]
CHANNELIZER_TAPS = 95
PULLIN_SYMBOLS = 240
PREAMBLE = 32
AGC_LEVEL = 256.0
BEAT_RATE = 38400.0
SYMBOL_RATE = 9600.0
FREQ_UNIT = BEAT_RATE / 65536.0
# Estimate error handed to the unit, in symbol rates, alternating in sign;
# section 10.1 gives 0.02 as the 99th percentile
PULLIN_RESIDUAL = 0.02

# Exact cases: seed, channels, samples per channel, share of random words,
# range of the samples in WAIT ahead of an estimate, and the chances per
# sample of a clear, of a clear or REACQ, and of TRACK
EXACT_CASES = {
    "exact_mixed.txt": (41, 4, 1400, 0.08, (20, 120), (0.004, 0.012, 0.004)),
    "exact_clean.txt": (42, 2, 1600, 0.0, (20, 120), (0.004, 0.012, 0.004)),
    "exact_long_wait.txt": (43, 2, 2400, 0.0, (150, 500), (0.0005, 0.0015, 0.001)),
}
EXACT_FIELDS = ("ch clr reacq track rate sidx gen "
                "mf_i mf_q a_i a_q b_i b_q "
                "est_valid est_busy est_settle est_freq est_theta sq rssi side "
                "m_valid m_i m_q m_side history")


def taps():
    full = {}
    for name, (kind, f0, width, scale, gain) in FILTERS.items():
        half = [coeffs.quantize(coeffs.tap_value(kind, f0, width, j - TAPS_HALF, scale))
                for j in range(TAPS_HALF + 1)]
        sign = -1 if kind == "odd" else 1
        full[name] = gain * np.array(half + [sign * v for v in half[-2::-1]], float) / 1024.0
    return full


def rrc(t):
    return np.array([coeffs.rrc(float(x), coeffs.ROLL_OFF) for x in np.atleast_1d(t)])


def pulse_amplitude():
    # Complex power 2 LEVEL^2 for a unit-energy pulse
    return math.sqrt(2.0) * LEVEL


def composite(name, tap_table):
    """g(tau) = sum_m h(m) p(tau - m / SPS), tau in 1 / RESOLUTION steps."""
    h = tap_table[name]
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


def synth(nsym, fo, rng, delay=0.0, ppm=0.0, preamble=0):
    sym = rng.choice([-1.0, 1.0], nsym)
    sym[:preamble] = [1.0 if k % 2 == 0 else -1.0 for k in range(preamble)]
    n = np.arange(SPS * nsym)
    t = n / SPS * (1.0 + ppm * 1e-6) - delay
    x = np.zeros(len(n), complex)
    for k, s in enumerate(sym):
        near = np.abs(t - k) <= PULSE_SPAN
        x[near] += s * rrc(t[near] - k)
    x *= pulse_amplitude() * np.exp(2j * np.pi * fo * t)
    return x


def filter_word(values):
    return np.clip(np.round(values), -32768, 32767).astype(np.int64)


# -----------------------------------------------------------------------------
# FLL slope cases
# -----------------------------------------------------------------------------

def fll_cases(tap_table, out):
    rng = np.random.default_rng(FLL_SEED)
    rows = []
    expected = []
    nsym = (FLL_SAMPLES + FLL_WARMUP) // SPS + 2 * PULSE_SPAN
    number = 0
    for _round in range(2):
        for fo in FLL_OFFSETS:
            rate = number % 3
            number += 1
            x = synth(nsym, fo, rng)
            a = np.convolve(x, tap_table["narrow_a"])
            b = np.convolve(x, tap_table["narrow_b"])
            start = SPS * PULSE_SPAN + FLL_WARMUP
            a = a[start:start + FLL_SAMPLES]
            b = b[start:start + FLL_SAMPLES]
            ai, aq = filter_word(a.real), filter_word(a.imag)
            bi, bq = filter_word(b.real), filter_word(b.imag)
            error = 4.0 * (aq * bi - ai * bq)
            expected.append((rate, fo, float(np.mean(error))))
            for k in range(FLL_SAMPLES):
                word = 0
                for v in (bq[k], bi[k], aq[k], ai[k]):
                    word = (word << 16) | (int(v) & 0xFFFF)
                rows.append(word)
    with open(os.path.join(out, "fll_vectors.hex"), "w") as handle:
        for word in rows:
            handle.write("%016x\n" % word)
    with open(os.path.join(out, "fll_expected.txt"), "w") as handle:
        for rate, fo, mean in expected:
            handle.write("%d %d %.1f\n" % (rate, int(round(fo * 1000)), mean))


# -----------------------------------------------------------------------------
# Pull-in beats
# -----------------------------------------------------------------------------

def neighbour_beats(rng, count, side):
    """Random-data neighbour at unit power per symbol, behind the channelizer."""
    n = np.arange(count)
    t = n / SPS
    symbols = rng.choice([-1.0, 1.0], count // SPS + 2 * PULSE_SPAN)
    x = np.zeros(count, complex)
    for k, symbol in enumerate(symbols):
        near = np.abs(t - k + PULSE_SPAN) <= PULSE_SPAN
        x[near] += symbol * rrc(t[near] - k + PULSE_SPAN)
    x *= np.exp(1j * (2.0 * np.pi * side * CHANNEL_SPACING * n / BEAT_RATE
                      + rng.uniform(0.0, 2.0 * np.pi)))
    taps = signal.remez(CHANNELIZER_TAPS, CHANNELIZER_BANDS, [1, 0], fs=BEAT_RATE)
    return signal.lfilter(taps, 1.0, x)


def pullin_beats(path, offsets, noise, seed, neighbour=None):
    """Beats of one channel per offset, interleaved slot by slot."""
    rng = np.random.default_rng(seed)
    n = np.arange(SPS * PULLIN_SYMBOLS)
    waves = []
    for number, offset in enumerate(offsets):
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
        if neighbour is not None:
            side = 1 if number % 2 == 0 else -1
            level = math.sqrt(2.0) * AGC_LEVEL * 10.0 ** (neighbour / 20.0)
            x += level * neighbour_beats(rng, len(n), side)
            x *= math.sqrt(2.0) * AGC_LEVEL / np.sqrt(np.mean(np.abs(x) ** 2))
        waves.append(np.clip(np.round(x.real), -2047, 2047) + 1j * np.clip(np.round(x.imag), -2047, 2047))
    with open(path, "w") as handle:
        handle.write("%d\n" % len(offsets))
        for number, offset in enumerate(offsets):
            residual = PULLIN_RESIDUAL * SYMBOL_RATE * (1 if number % 2 == 0 else -1)
            estimate = int(round(16.0 * (offset + residual) / FREQ_UNIT))
            handle.write("%d %d\n" % (int(round(offset / FREQ_UNIT)), estimate))
        for k in range(len(n)):
            for channel, wave in enumerate(waves):
                handle.write("%d %d %d\n" % (channel, int(wave[k].real), int(wave[k].imag)))


# -----------------------------------------------------------------------------
# Integer model of sections 4.2, 4.4.5 and 6
# -----------------------------------------------------------------------------

FLL_SCALE = 13
# EST_SETTLE per rate, section 9
EST_SETTLE = {0: 21, 1: 22, 2: 22}
FLL_GAIN = 3
FLL_SAT_W = 12
ENTRY_W = 18
PHASE_W = 24
KP = (7, 3)
KI = (2, 0)
CLIP_BIT = 9


def saturate(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def round_away(value):
    return int(math.copysign(math.floor(abs(value) + 0.5), value))


class Channel:
    def __init__(self):
        self.clear()

    def clear(self):
        self.theta = 0
        self.wrap = 0
        self.integ = 0
        self.power = 0
        self.mf = [0j, 0j, 0j]
        self.prev = [0, 0]
        self.clip = 0


def fll_correction(a, b, rate):
    error = 4 * (a[1] * b[0] - a[0] * b[1])
    k = FLL_SCALE + FLL_GAIN + rate
    return saturate((error + (1 << (k - 1))) >> k, FLL_SAT_W)


def timing_error(state, a, b):
    x = a[0] * a[0] + a[1] * a[1] - b[0] * b[0] - b[1] * b[1]
    y = 2 * (a[0] * b[0] + a[1] * b[1])
    p = min((a[0] * a[0] + a[1] * a[1] + b[0] * b[0] + b[1] * b[1]) >> 8, (1 << 24) - 1)
    lead = max(state.power.bit_length() - 1, 0)
    shift = max(lead - 4, 0)
    xn = saturate(x >> shift, 16)
    yn = saturate(y >> shift, 16)
    if p > state.power:
        state.power += (p - state.power) >> 2
    else:
        state.power -= (state.power - p) >> 5
    phi = ((state.theta >> 16) + 64) % 256
    c = round_away(2047 * math.cos(2 * math.pi * phi / 256))
    s = round_away(2047 * math.sin(2 * math.pi * phi / 256))
    return saturate((yn * c - xn * s) >> 12, 16)


def farrow(x, mu):
    x0, x1, x2, x3 = x
    d3 = -x0 + 3 * x1 - 3 * x2 + x3
    d2 = 3 * x0 - 6 * x1 + 3 * x2
    d1 = -2 * x0 - 3 * x1 + 6 * x2 - x3
    t2 = d2 + ((d3 * mu) >> 12)
    t1 = d1 + ((t2 * mu) >> 12)
    v = (mu * 2731) >> 14
    return saturate(x1 + ((t1 * v + (1 << 11)) >> 12), 16)


def model_sample(state, s):
    """One sample of a channel: outputs and history row, row updated."""
    if s["clr"]:
        state.clear()
    elif s["reacq"]:
        state.theta = 0
        state.wrap = 0
        state.integ = 0
        state.prev = [0, 0]
    if s["est_valid"]:
        state.theta = s["est_theta"]
        state.wrap = 0
        state.integ = 0
    strobe = state.wrap
    theta_row = state.theta
    a = (s["a_i"], s["a_q"])
    b = (s["b_i"], s["b_q"])

    # Correction and history row, held while busy and in tracking
    if s["est_valid"]:
        correction = saturate(s["est_freq"], ENTRY_W)
    elif s["est_busy"] or s["track"]:
        correction = 0
    else:
        correction = fll_correction(a, b, s["rate"])
    mask = (1 << ENTRY_W) - 1
    history = ((s["gen"] << 70) | (s["sidx"] << 54) | ((state.prev[1] & mask) << 36)
               | ((state.prev[0] & mask) << 18) | (correction & mask))
    state.prev = [correction, state.prev[0]]

    # Loop: the proportional path holds in SETTLE and at the estimate, the
    # integrator whenever the estimator is busy, and the tracking gains
    # apply with TRACK or once the estimator is no longer busy
    error = timing_error(state, a, b)
    proportional = 0 if s["est_settle"] or s["est_valid"] else error
    integral = 0 if s["est_busy"] or s["est_valid"] else error
    tracking = int(bool(s["track"] or not s["est_busy"]))
    state.integ = saturate(state.integ + (integral << KI[tracking]), 24)
    total = state.theta + (1 << 22) + (proportional << KP[tracking]) + (state.integ >> 8)
    assert total >= 0
    state.theta = total % (1 << PHASE_W)
    state.wrap = int(total >= (1 << PHASE_W))

    # Symbol from x0 to x3, samples n - 3 to n
    mf = complex(s["mf_i"], s["mf_q"])
    history_mf = [state.mf[2], state.mf[1], state.mf[0], mf]
    state.mf = [mf, state.mf[0], state.mf[1]]
    m_i = m_q = 0
    if strobe and not s["est_settle"]:
        mu = 4096 - min(theta_row >> 10, 4096)
        m_i = farrow([int(v.real) for v in history_mf], mu)
        m_q = farrow([int(v.imag) for v in history_mf], mu)
    m_valid = int(bool(strobe or s["clr"] or s["reacq"]))

    # CLIP of every sample since the last output
    clip = state.clip | ((s["side"] >> CLIP_BIT) & 1)
    state.clip = 0 if m_valid else clip
    side = ((s["side"] & ~0x3FF & ((1 << 26) - 1)) | (clip << CLIP_BIT)
            | (s["est_settle"] << 26) | (s["sq"] << 8) | (s["rssi"] & 0xFF))
    return m_valid, m_i, m_q, side, history


def exact_case(path, seed, channels, samples, random_share, wait_range, chances, tap_table):
    rng = np.random.default_rng(seed)
    streams = []
    for ch in range(channels):
        fo = rng.uniform(-0.02, 0.02)
        ppm = rng.choice([-100.0, 100.0])
        nsym = samples // SPS + 2 * PULSE_SPAN + 8
        x = synth(nsym, fo, rng, delay=rng.uniform(0.0, 1.0), ppm=ppm, preamble=40)
        x *= np.exp(2j * np.pi * rng.uniform())
        if ch % 2 == 1:
            x *= 10.0 ** (rng.uniform(-12.0, 6.0) / 20.0)
        outputs = {name: np.convolve(x, tap_table[name])[2 * TAPS_HALF:] for name in FILTERS}
        streams.append(outputs)

    states = [Channel() for _ in range(channels)]
    sidx = [0] * channels
    gen = [int(rng.integers(16)) for _ in range(channels)]
    count = [0] * channels
    track = [0] * channels
    rate = [ch % 3 for ch in range(channels)]
    # Estimator per channel: samples to the estimate, then SETTLE
    est_wait = [int(rng.integers(*wait_range)) for _ in range(channels)]
    est_settle = [0] * channels
    est_idle = [False] * channels
    lines = ["# " + EXACT_FIELDS]
    total = channels * samples
    done = 0
    while done < total:
        ch = int(rng.integers(channels))
        if count[ch] >= samples:
            continue
        n = count[ch]
        count[ch] += 1
        done += 1
        draw = rng.uniform()
        clr = int(n == 0 or draw < chances[0])
        reacq = int(not clr and draw < chances[1])
        if clr:
            gen[ch] = (gen[ch] + 1) % 16
            sidx[ch] = 0
        if clr or reacq:
            track[ch] = 0
            if clr or est_idle[ch] or est_settle[ch] > 0:
                est_wait[ch] = int(rng.integers(*wait_range))
            est_settle[ch] = 0
            est_idle[ch] = False
        elif not track[ch] and rng.uniform() < chances[2]:
            track[ch] = 1
        if track[ch] and not est_idle[ch]:
            est_idle[ch] = True
            est_settle[ch] = 0
            est_wait[ch] = -1

        # Estimator outputs
        est_valid = est_busy = settle = 0
        est_freq = est_theta = 0
        if not est_idle[ch]:
            if est_settle[ch] > 0:
                settle = est_busy = 1
                est_settle[ch] -= 1
                if est_settle[ch] == 0:
                    est_idle[ch] = True
            elif est_wait[ch] > 0 or clr or reacq:
                # A clear or a REACQ never carries the estimate
                est_busy = 1
                est_wait[ch] = max(est_wait[ch] - 1, 0)
            else:
                est_valid = 1
                est_settle[ch] = EST_SETTLE[rate[ch]]
                big = rng.uniform() < 0.3
                est_freq = int(rng.integers(-(1 << 20), 1 << 20) if big
                               else rng.integers(-(1 << 16), 1 << 16))
                est_theta = int(rng.integers(1 << 24))

        words = {}
        stream = streams[ch]
        index = n % (len(stream["mf"]) - 1)
        for name, (key_i, key_q) in (("mf", ("mf_i", "mf_q")), ("narrow_a", ("a_i", "a_q")),
                                     ("narrow_b", ("b_i", "b_q"))):
            value = stream[name][index]
            words[key_i] = int(filter_word(value.real))
            words[key_q] = int(filter_word(value.imag))
            if rng.uniform() < random_share:
                words[key_i] = int(rng.integers(-32768, 32768))
                words[key_q] = int(rng.integers(-32768, 32768))
        s = dict(ch=ch, clr=clr, reacq=reacq, track=track[ch], rate=rate[ch],
                 sidx=sidx[ch], gen=gen[ch], est_valid=est_valid, est_busy=est_busy,
                 est_settle=settle, est_freq=est_freq, est_theta=est_theta,
                 sq=int(rng.integers(2)), rssi=int(rng.integers(-128, 128)),
                 side=int(rng.integers(1 << 26)), **words)
        # CLIP on one sample in 32, taken from side bits that the unit
        # replaces, so that the OR over a symbol is not always set
        if s["side"] & 0xF:
            s["side"] &= ~(1 << CLIP_BIT)
        m_valid, m_i, m_q, m_side, history = model_sample(states[ch], s)
        sidx[ch] = (sidx[ch] + 1) % (1 << 16)
        fields = [s[name] for name in EXACT_FIELDS.split()[:20]]
        lines.append(" ".join(str(v) for v in fields) + " %x %d %d %d %x %x" % (
            s["side"], m_valid, m_i, m_q, m_side, history))
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=os.path.join(ROOT, "dv", "tests", "cases", "fll_timing"))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    tap_table = taps()
    for name in ("mf", "narrow_a", "narrow_b"):
        g = composite(name, tap_table)
        write_hex(os.path.join(args.out, "pulse_%s.hex" % name),
                  np.round(g * (1 << PULSE_FRAC)), 24)
    tau = np.arange(-SPAN * RESOLUTION, SPAN * RESOLUTION) / RESOLUTION
    p = rrc(tau)
    p[np.abs(tau) > PULSE_SPAN] = 0.0
    write_hex(os.path.join(args.out, "pulse_rrc.hex"),
              np.round(p * pulse_amplitude() * (1 << PULSE_FRAC)), 24)
    fll_cases(tap_table, args.out)
    for name, (offsets, noise, seed, neighbour) in PULLIN_CASES.items():
        pullin_beats(os.path.join(args.out, name), offsets, noise, seed, neighbour)
    for name, (seed, channels, samples, share, wait_range, chances) in EXACT_CASES.items():
        exact_case(os.path.join(args.out, name), seed, channels, samples, share, wait_range,
                   chances, tap_table)


if __name__ == "__main__":
    main()
