#!/usr/bin/env python3
# =============================================================================
# filter_model.py : fixed-point filter array model and test vectors
# =============================================================================
"""Bit-exact model of the filter array, written from the demodulation
algorithm, section 5, and the vector files that the testbench replays.

Each vector line is one 4-sps sample, in hexadecimal:

    gap tag side i q mf_i mf_q na_i na_q nb_i nb_q wa_i wa_q wb_i wb_q z0 z1 z4 z16 b

gap is the number of clocks from the previous s_valid. A gap of 0 lets the
testbench choose a random gap of at least 16, and RESET_GAP asks it to reset
the unit while the previous sample is in flight and to present this sample
in the first cycle after the reset. Outputs are 16-bit two's complement. The
samples z0, z1, z4 and z16 of the carrier estimator (section 4.4.1) are 20
bits each, Q in the upper 10 bits: at 9.6 kbaud (RATE 0 in the tag) the
nine-tap band limit over the line, otherwise x(n), x(n - 1), x(n - 4) and
x(n - 16), with the line zero before a clear. b is the band limit of the
burst detector's RSSI (section 3.4), symmetric over x(n) to x(n - 32) with
its centre at x(n - 16), formed at every rate, in the same format.
"""

import argparse
import math
import os

import numpy as np

# Section 5 figures
TAPS = 33
HALF = 16
SPS = 4
ROLL_OFF = 0.25
PAIRS = {"narrow": (0.55, 0.35, 0.59), "wide": (1.0, 1.5, 1.0)}
COEF_W = 12
COEF_FRAC = 10
LINE_W = 10
OUT_W = 16
SHIFT = {"mf": 7, "narrow": 8, "wide": 6}

# Tag fields
TAG_W = 86
TAG_CH_LSB = 0
TAG_CLR = 63
TAG_RATE_LSB = 59
SIDE_W = 27
LAGS = (0, 1, 4, 16)
BAND = (-3, -4, 4, 20, 30, 20, 4, -4, -3)
BAND_LIMIT = 511
# Taps g(0) to g(16) of the RSSI band limit, g(32 - i) = g(i)
BURST_HALF = (1, 1, 1, -2, -3, -3, 1, 6, 7, 2, -8, -15, -10, 9, 38, 65, 76)
BURST = BURST_HALF + BURST_HALF[-2::-1]
BURST_SUM = sum(BURST)
BURST_SHIFT = BURST_SUM.bit_length() - 1
assert len(BURST) == TAPS and BURST_SUM == 1 << BURST_SHIFT

OUT_NAMES = ["mf", "na", "nb", "wa", "wb"]
RESET_GAP = 0xFF


def rrc_pulse(t):
    b = ROLL_OFF
    if abs(t) < 1e-9:
        return 1.0 + b * (4.0 / math.pi - 1.0)
    if abs(1.0 - (4.0 * b * t) ** 2) < 1e-9:
        return b / math.sqrt(2.0) * ((1.0 + 2.0 / math.pi) * math.sin(math.pi / (4.0 * b))
                                     + (1.0 - 2.0 / math.pi) * math.cos(math.pi / (4.0 * b)))
    return ((math.sin(math.pi * t * (1.0 - b)) + 4.0 * b * t * math.cos(math.pi * t * (1.0 + b)))
            / (math.pi * t * (1.0 - (4.0 * b * t) ** 2)))


def band_edge(f0, width, gain, t):
    den = 1.0 - 4.0 * width * width * t * t
    lobe = math.pi / 4.0 if abs(den) < 1e-9 else math.cos(math.pi * width * t) / den
    lobe *= gain
    return lobe * math.cos(2.0 * math.pi * f0 * t), lobe * math.sin(2.0 * math.pi * f0 * t)


def to_fixed(value):
    """Round half away from zero to COEF_FRAC fraction bits."""
    scaled = abs(value) * (1 << COEF_FRAC)
    q = int(math.floor(scaled + 0.5))
    q = -q if value < 0 else q
    assert -(1 << (COEF_W - 1)) <= q < (1 << (COEF_W - 1))
    return q


def coefficients():
    """Integer taps h[n + 16] for n = -16 .. 16, per output."""
    taps = {name: [] for name in OUT_NAMES}
    for n in range(-HALF, HALF + 1):
        t = n / SPS
        taps["mf"].append(to_fixed(rrc_pulse(t)))
        for key, prefix in (("narrow", "n"), ("wide", "w")):
            a, b = band_edge(*PAIRS[key], t)
            taps[prefix + "a"].append(to_fixed(a))
            taps[prefix + "b"].append(to_fixed(b))
    return taps


def shift_of(name):
    return SHIFT["mf"] if name == "mf" else SHIFT["narrow"] if name[0] == "n" else SHIFT["wide"]


def round_clip(acc, shift):
    value = (acc + (1 << (shift - 1))) >> shift
    return max(-(1 << (OUT_W - 1)), min((1 << (OUT_W - 1)) - 1, value))


def band_limit(window, lag):
    """zk of the demodulation algorithm, section 4.4.1, at 9.6 kbaud."""
    out = []
    for part in range(2):
        total = sum(h * window[lag + k][part] for k, h in enumerate(BAND))
        out.append(max(-BAND_LIMIT, min(BAND_LIMIT, (total + 32) >> 6)))
    return tuple(out)


def burst_limit(window):
    """Band limit of the RSSI, with half the tap sum added and saturated."""
    out = []
    for part in range(2):
        total = sum(h * window[k][part] for k, h in enumerate(BURST))
        out.append(max(-BAND_LIMIT, min(BAND_LIMIT, (total + BURST_SUM // 2) >> BURST_SHIFT)))
    return tuple(out)


class FilterModel:
    """Per-channel history and direct-form convolution."""

    def __init__(self):
        self.taps = coefficients()
        self.history = {}

    def step(self, channel, clear, i, q, narrow=False):
        if clear or channel not in self.history:
            assert clear, "first sample of a channel must clear"
            self.history[channel] = [(0, 0)] * (TAPS - 1)
        window = [(i, q)] + self.history[channel]
        self.history[channel] = window[:TAPS - 1]
        out = {}
        for name in OUT_NAMES:
            h = self.taps[name]
            # y(k) = sum over n of h(n) x(k - 16 - n); window[j] = x(k - j)
            acc_i = sum(h[j] * window[j][0] for j in range(TAPS))
            acc_q = sum(h[j] * window[j][1] for j in range(TAPS))
            out[name] = (round_clip(acc_i, shift_of(name)), round_clip(acc_q, shift_of(name)))
        out["lags"] = [band_limit(window, lag) if narrow else window[lag] for lag in LAGS]
        out["lags"].append(burst_limit(window))
        return out


# =============================================================================
# Stimulus
# =============================================================================
def rrc_bpsk(rng, symbols, rms):
    """Noise-free BPSK on I, RRC shaped at 4 sps, with a random carrier phase."""
    pulse = np.array([rrc_pulse(n / SPS) for n in range(-HALF, HALF + 1)])
    impulses = np.zeros(symbols * SPS)
    impulses[::SPS] = rng.choice([-1.0, 1.0], symbols)
    shaped = np.convolve(impulses, pulse)[HALF:HALF + symbols * SPS]
    phase = rng.uniform(0.0, 2.0 * math.pi)
    complex_wave = shaped * np.exp(1j * phase)
    scale = rms * math.sqrt(2.0) / math.sqrt(np.mean(np.abs(complex_wave) ** 2))
    complex_wave *= scale
    lim = (1 << (LINE_W - 1))
    return [(int(np.clip(round(v.real), -lim, lim - 1)), int(np.clip(round(v.imag), -lim, lim - 1)))
            for v in complex_wave]


class Writer:
    def __init__(self, rng, num_channels):
        self.rng = rng
        self.num_channels = num_channels
        self.model = FilterModel()
        self.lines = []
        self.peaks = []

    def clear_all(self, first_gap=0):
        """Clear every channel in random order, as after enabling them."""
        for k, channel in enumerate(self.rng.permutation(self.num_channels)):
            self.sample(int(channel), True, self.random_value("gauss"), self.random_value("gauss"),
                        gap=first_gap if k == 0 else 0)

    def sample(self, channel, clear, i, q, gap=0):
        tag = (int(self.rng.integers(0, 1 << 62)) | (int(self.rng.integers(0, 1 << 62)) << 62)) & (
            (1 << TAG_W) - 1)
        tag &= ~(((1 << 7) - 1) << TAG_CH_LSB)
        tag &= ~(1 << TAG_CLR)
        tag |= channel << TAG_CH_LSB
        tag |= int(bool(clear)) << TAG_CLR
        side = int(self.rng.integers(0, 1 << SIDE_W))
        narrow = ((tag >> TAG_RATE_LSB) & 3) == 0
        out = self.model.step(channel, clear, i, q, narrow)
        self.peaks.append(out["mf"])
        mask16 = (1 << OUT_W) - 1
        mask10 = (1 << LINE_W) - 1
        fields = ["%x" % gap, "%022x" % tag, "%07x" % side, "%03x" % (i & mask10), "%03x" % (q & mask10)]
        for name in ("mf", "na", "nb", "wa", "wb"):
            fields += ["%04x" % (out[name][0] & mask16), "%04x" % (out[name][1] & mask16)]
        for lag_i, lag_q in out["lags"]:
            fields.append("%05x" % (((lag_q & mask10) << LINE_W) | (lag_i & mask10)))
        self.lines.append(" ".join(fields))

    def random_value(self, style):
        lim = 1 << (LINE_W - 1)
        if style == "uniform":
            return int(self.rng.integers(-lim, lim))
        if style == "gauss":
            return int(np.clip(round(self.rng.normal(0.0, 64.0)), -lim, lim - 1))
        return int(self.rng.choice([-lim, lim - 1]))

    def write(self, path):
        with open(path, "w") as handle:
            handle.write("\n".join(self.lines) + "\n")


def scenario_random(rng, num_channels, count):
    """Every channel cleared first, then interleaved channels with clears."""
    writer = Writer(rng, num_channels)
    writer.clear_all()
    styles = ["uniform", "gauss", "extreme"]
    style = "gauss"
    for _ in range(count):
        if rng.random() < 0.05:
            style = styles[int(rng.integers(0, len(styles)))]
        channel = int(rng.integers(0, num_channels))
        clear = rng.random() < 0.03
        writer.sample(channel, clear, writer.random_value(style), writer.random_value(style))
    return writer


def scenario_recur(rng, num_channels):
    """One channel in consecutive slots, then two channels alternating."""
    writer = Writer(rng, num_channels)
    channel = num_channels - 1
    for k in range(150):
        clear = k == 0 or k == 70 or k == 71
        writer.sample(channel, clear, writer.random_value("uniform"), writer.random_value("uniform"),
                      gap=16)
    for k in range(100):
        other = k % 2
        clear = k < 2 or k == 51
        writer.sample(other, clear, writer.random_value("gauss"), writer.random_value("gauss"), gap=16)
    # Full-scale sign patterns of the narrow b filter and of the RSSI band
    # limit, their largest outputs
    lim = 1 << (LINE_W - 1)
    for taps in (writer.model.taps["nb"], BURST):
        pattern = [(lim - 1) if taps[j] > 0 else -lim for j in range(TAPS)][::-1]
        writer.sample(channel, True, 0, 0, gap=16)
        for value in pattern + [-v - 1 for v in pattern]:
            writer.sample(channel, False, value, -value - 1, gap=16)
    return writer


def scenario_bpsk(rng, num_channels):
    """Clean RRC-shaped BPSK at the AGC level on two interleaved channels."""
    writer = Writer(rng, num_channels)
    waves = [rrc_bpsk(rng, 100, 64.0) for _ in range(2)]
    for k in range(len(waves[0])):
        for channel in range(2):
            i, q = waves[channel][k]
            writer.sample(channel, k == 0, i, q)
    return writer


def scenario_reset(rng, num_channels):
    """Resets with a sample in flight, each followed by clears of all channels."""
    writer = Writer(rng, num_channels)
    writer.clear_all()
    for _ in range(4):
        for _ in range(60):
            channel = int(rng.integers(0, num_channels))
            writer.sample(channel, False, writer.random_value("uniform"),
                          writer.random_value("uniform"))
        writer.clear_all(first_gap=RESET_GAP)
    for _ in range(30):
        channel = int(rng.integers(0, num_channels))
        writer.sample(channel, False, writer.random_value("gauss"), writer.random_value("gauss"))
    return writer


def check_scaling():
    """Matched-filter symbol peak of the nominal signal and full-scale bound."""
    rng = np.random.default_rng(7)
    model = FilterModel()
    wave = rrc_bpsk(rng, 2000, 64.0)
    outputs = [model.step(0, k == 0, i, q) for k, (i, q) in enumerate(wave)]
    magnitudes = np.array([math.hypot(*out["mf"]) for out in outputs])
    # Symbol centres lie 2 x 16 samples after the impulses
    best = max(range(SPS), key=lambda p: magnitudes[2 * HALF + p::SPS][20:-20].mean())
    peak = magnitudes[best::SPS][20:-20].mean()
    assert 2 ** 11 <= peak <= 2 ** 12, peak
    for name in OUT_NAMES:
        worst = sum(abs(c) for c in model.taps[name]) * (1 << (LINE_W - 1))
        assert (worst >> shift_of(name)) < (1 << (OUT_W - 1)), name
    return peak


def main():
    parser = argparse.ArgumentParser(description="filter array vectors")
    here = os.path.dirname(os.path.abspath(__file__))
    default_out = os.path.normpath(os.path.join(here, "..", "..", "tests", "cases", "filter_array"))
    parser.add_argument("--out", default=default_out)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    peak = check_scaling()
    print("matched-filter symbol peak %.0f" % peak)

    rng = np.random.default_rng(args.seed)
    scenario_random(rng, 8, 900).write(os.path.join(args.out, "random_n8.hex"))
    scenario_recur(rng, 8).write(os.path.join(args.out, "recur_n8.hex"))
    scenario_bpsk(rng, 8).write(os.path.join(args.out, "bpsk_n8.hex"))
    scenario_reset(rng, 8).write(os.path.join(args.out, "reset_n8.hex"))
    scenario_random(rng, 128, 300).write(os.path.join(args.out, "random_n128.hex"))


if __name__ == "__main__":
    main()
