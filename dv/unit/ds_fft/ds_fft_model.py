#!/usr/bin/env python3
# =============================================================================
# ds_fft_model.py : stimulus and expected bins of the search line and FFT
# =============================================================================
"""Integer model of the code search's line, despreading, FFT, bin powers and
window energy (Mintaka-DS acquisition and despreading, sections 2.1 to 2.6).
Writes beats.txt, codes.txt and expected.txt into the output folder."""

import argparse
import os

import numpy as np

Q_SHIFT = 7
Q_MAX = 7
POWER_SHIFT = 6
POWER_MAX = 65535
BIN_MAX = 34
CHIPS = 64
CODES = 16
SIDX_MOD = 1 << 16
T_MOD = 1 << 15


def rounded(value):
    return int(np.floor(value + 0.5))


def twiddle(exponent, size):
    angle = 2.0 * np.pi * exponent / size
    return (rounded(256.0 * np.cos(angle)), rounded(-256.0 * np.sin(angle)))


def scale(value):
    return (value + 128) >> 8


def rotate(point, exponent, size):
    real, imag = point
    tw_real, tw_imag = twiddle(exponent % size, size)
    return (scale(real * tw_real - imag * tw_imag),
            scale(real * tw_imag + imag * tw_real))


def times_minus_j(point, power):
    real, imag = point
    for _ in range(power % 4):
        real, imag = imag, -real
    return (real, imag)


def add(first, second):
    return (first[0] + second[0], first[1] + second[1])


def quantize(value):
    return max(-Q_MAX, min(Q_MAX, (value + (1 << (Q_SHIFT - 1))) >> Q_SHIFT))


def fft64(points):
    """Radix-4 decimation in frequency of the algorithm, n = 16 n1 + 4 n2 + n3."""
    b1 = {}
    for k1 in range(4):
        for n2 in range(4):
            for n3 in range(4):
                total = (0, 0)
                for n1 in range(4):
                    total = add(total, times_minus_j(points[16 * n1 + 4 * n2 + n3], n1 * k1))
                b1[(k1, n2, n3)] = rotate(total, 4 * n2 * k1, 64)
    b2 = {}
    for k1 in range(4):
        for k2 in range(4):
            for n3 in range(4):
                total = (0, 0)
                for n2 in range(4):
                    total = add(total, times_minus_j(b1[(k1, n2, n3)], n2 * k2))
                b2[(k1, k2, n3)] = rotate(total, n3 * (k1 + 4 * k2), 64)
    out = [None] * 64
    for k1 in range(4):
        for k2 in range(4):
            for k3 in range(4):
                total = (0, 0)
                for n3 in range(4):
                    total = add(total, times_minus_j(b2[(k1, k2, n3)], n3 * k3))
                out[k1 + 4 * k2 + 16 * k3] = total
    return out


def half(window, chips, odd):
    """Bins {k: P} and energy E of one half of a hypothesis."""
    despread = []
    energy = 0
    for n, (x_i, x_q) in enumerate(window):
        sign = -1 if (chips >> n) & 1 else 1
        despread.append((sign * x_i, sign * x_q))
        energy += x_i * x_i + x_q * x_q
    if odd:
        points = [rotate((2 * d_i, 2 * d_q), n, 128)
                  for n, (d_i, d_q) in enumerate(despread)]
    else:
        points = [(2 * d_i, 2 * d_q) for d_i, d_q in despread]
    out = fft64(points)
    bins = {}
    for m, (x_real, x_imag) in enumerate(out):
        signed_m = m if m < 32 else m - 64
        k = 2 * signed_m + (1 if odd else 0)
        if abs(k) <= BIN_MAX:
            bins[k] = min((x_real * x_real + x_imag * x_imag) >> POWER_SHIFT, POWER_MAX)
    return bins, energy


SCENARIOS = {
    # name: beats, gaps, channels used, channel numbers up to
    "single": (1200, [16], 1, 4),
    "back_to_back": (2400, [16], 4, 4),
    "random": (2400, [16, 16, 16, 17, 19, 23, 31, 40], 4, 4),
    "macro": (4000, [16, 16, 17, 20], 12, 128),
    "reset": (2400, [16, 16, 18], 3, 4),
}

# Beats of the reset scenario that follow a reset, one in RESET_EVERY
RESET_EVERY = 150


def scenario_beats(name, rng):
    """Yields (gap, channel, sidx, mf_i, mf_q, reset) for the scenario."""
    count, gaps, used, limit = SCENARIOS[name]
    numbers = [int(number) for number in rng.choice(limit, size=used, replace=False)]
    sidx = {number: int(rng.integers(0, SIDX_MOD)) for number in numbers}
    level = {number: int(rng.integers(200, 1200)) for number in numbers}
    for beat in range(count):
        reset = name == "reset" and beat > 0 and rng.integers(0, RESET_EVERY) == 0
        channel = numbers[int(rng.integers(0, used))]
        gap = int(rng.choice(gaps))
        wide = rng.random() < 0.02
        spread = 40000 if wide else level[channel]
        mf_i = int(np.clip(rng.normal(0, spread), -32768, 32767))
        mf_q = int(np.clip(rng.normal(0, spread), -32768, 32767))
        yield gap, channel, sidx[channel], mf_i, mf_q, int(reset)
        sidx[channel] = (sidx[channel] + 1) % SIDX_MOD


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--scenario", default="random")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    codes = [int(rng.integers(0, 1 << 62)) * 4 + int(rng.integers(0, 4))
             for _ in range(CODES)]
    code_of = [int(rng.integers(0, CODES)) for _ in range(SCENARIOS[args.scenario][3])]
    line = [[[None] * 64 for _ in range(2)] for _ in range(SCENARIOS[args.scenario][3])]

    os.makedirs(args.out, exist_ok=True)
    compared = 0
    with open(os.path.join(args.out, "beats.txt"), "w") as beats, \
            open(os.path.join(args.out, "expected.txt"), "w") as expected:
        for gap, channel, sidx, mf_i, mf_q, reset in scenario_beats(args.scenario, rng):
            code = code_of[channel]
            beats.write(f"{gap} {channel} {sidx} {mf_i & 0xFFFF} {mf_q & 0xFFFF} {code} "
                        f"{reset}\n")
            if sidx % 2 == 0:
                t_write = (sidx // 2) % T_MOD
                line[channel][t_write % 2][(t_write >> 1) % 64] = (quantize(mf_i), quantize(mf_q))
            odd = sidx % 2 == 0
            t = ((sidx - 1) // 2 if sidx % 2 else ((sidx - 2) % SIDX_MOD) // 2) % T_MOD
            parity, position = t % 2, (t >> 1) % 64
            window = [line[channel][parity][(position - 63 + n) % 64] for n in range(64)]
            if any(sample is None for sample in window):
                expected.write(f"0 {int(odd)} 0" + " -1" * (2 * BIN_MAX + 1) + "\n")
                continue
            bins, energy = half(window, codes[code], odd)
            powers = [bins.get(k, -1) for k in range(-BIN_MAX, BIN_MAX + 1)]
            expected.write(f"1 {int(odd)} {energy} " + " ".join(map(str, powers)) + "\n")
            compared += 1
    with open(os.path.join(args.out, "codes.txt"), "w") as handle:
        for code in codes:
            handle.write(f"{code:016x}\n")
    print(f"{compared} beats with complete windows")


if __name__ == "__main__":
    main()
