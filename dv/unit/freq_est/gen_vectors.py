#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : sample streams and expected results of the carrier estimator
# =============================================================================
"""Write the sample streams of the carrier estimator tests, with the expected
result of every sample from an integer model of the demodulation algorithm,
section 4.4.

Each stream is the 4-sps decimator output of one channel: bursts of
root-raised-cosine BPSK (roll-off 0.25) with the 32-symbol alternating
preamble and random data, behind a stretch of noise, with a carrier and a
clock offset and white Gaussian noise. The signal is drawn at the beat rate
(4 D samples per symbol) and passed through the CIC of section 4.3, so that
C1 reads low behind it as in the chain. Each segment of a stream starts with
a clear or a reacquire, and TRACK may be set on its later samples.

File format, text: a comment line, a line "streams S", then per stream a line
"stream N" and N sample lines of 16 integers:

    flags sidx rate z0_i z0_q z1_i z1_q z4_i z4_q z16_i z16_q
    expect freq theta truth bound

flags holds CLR (bit 0), REACQ (bit 1) and TRACK (bit 2). z0, z1, z4 and z16
are the samples that the filter array hands over: at 9.6 kbaud the nine-tap
band limit of section 4.4.1 over the decimator output, otherwise x(n), x(n -
1), x(n - 4) and x(n - 16), with the line zero before a clear. expect holds
m_est_valid (bit 0), m_est_busy (bit 1) and m_est_settle (bit 2), freq and
theta the values of m_est_freq and m_est_theta. truth is the carrier offset
of the burst in units of the estimate (1/16 of 38400 / 65536 Hz) and bound
the allowed error, 0 where the estimate is not judged.
"""

import argparse
import math
import os

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(HERE, "..", "..", "..")

# =============================================================================
# Section 4.4 figures
# =============================================================================
SUM_W = 24
POWER_W = 23
COUNT_MAX = 31
EST_COUNT = 24
EST_POWER = 256
EST_HOLD = 16
REFERENCE_SHIFT = 6
COHERENCE_NUM = {0: 12, 1: 9, 2: 9}
COHERENCE_DEN = 16
LINE_NUM = 4
EST_SETTLE = {0: 21, 1: 22, 2: 22}
BAND = (-3, -4, 4, 20, 30, 20, 4, -4, -3)
LAGS = (0, 1, 4, 16)
BAND_SPAN = 8
SOLVE_SAMPLES = 3
ANGLE_W = 20
CORDIC_W = 18
NORM_W = 16
OFFSET_W = 23
EST_W = 21
THETA_W = 24
K_OF_RATE = {0: 0, 1: 21, 2: 23}
ATAN = [int(round(2 ** 19 * math.atan(2.0 ** -i) / math.pi)) for i in range(16)]
QUARTER = 1 << 18

WAIT, SOLVE, SETTLE, IDLE = 0, 1, 2, 3
CLR, REACQ, TRACK = 1, 2, 4

# =============================================================================
# Signal
# =============================================================================
SPS = 4
ROLL_OFF = 0.25
PULSE_SPAN = 8
PREAMBLE = 32
LEVEL = 64.0
BEAT_RATE = 38400.0
UNIT = BEAT_RATE / 65536.0 / 16.0
RATES = {0: 9600.0, 1: 4800.0, 2: 2400.0}
LIMIT = 511


def rrc(t):
    t = np.asarray(t, float)
    out = np.empty_like(t)
    b = ROLL_OFF
    for k, v in enumerate(t):
        if v == 0.0:
            out[k] = 1.0 - b + 4.0 * b / math.pi
        elif abs(abs(4.0 * b * v) - 1.0) < 1e-12:
            out[k] = (b / math.sqrt(2.0)) * (
                (1.0 + 2.0 / math.pi) * math.sin(math.pi / (4.0 * b))
                + (1.0 - 2.0 / math.pi) * math.cos(math.pi / (4.0 * b)))
        else:
            out[k] = (math.sin(math.pi * v * (1.0 - b))
                      + 4.0 * b * v * math.cos(math.pi * v * (1.0 + b))) / (
                math.pi * v * (1.0 - (4.0 * b * v) ** 2))
    return out


PULSE_ENERGY = float(np.sum(rrc(np.arange(-PULSE_SPAN * SPS, PULSE_SPAN * SPS + 1) / SPS) ** 2))


def cic_weights(decimation):
    box = np.ones(decimation)
    return np.convolve(box, box) / decimation ** 2


def segment_signal(rng, rate, lead, symbols, offset_hz, ppm, ebn0, level, span=PULSE_SPAN):
    """Decimator output of noise for lead samples, then a burst of symbols."""
    d = 1 << rate
    beats = (lead + symbols * SPS) * d
    data = rng.choice([-1.0, 1.0], symbols)
    data[:PREAMBLE] = [1.0 if k % 2 == 0 else -1.0 for k in range(min(PREAMBLE, symbols))]
    n = np.arange(beats)
    t = (n / d - lead) / SPS * (1.0 + ppm * 1e-6) - rng.uniform(0.0, 1.0)
    x = np.zeros(beats, complex)
    for k, symbol in enumerate(data):
        near = np.abs(t - k) <= span
        x[near] += symbol * rrc(t[near] - k)
    x[t < -span] = 0.0
    amplitude = math.sqrt(2.0) * level
    phase = 2.0 * math.pi * offset_hz * n / BEAT_RATE + rng.uniform(0.0, 2.0 * math.pi)
    x *= amplitude * np.exp(1j * phase)
    if ebn0 is not None:
        # Noise density in the 4-sps band, widened by D at the beat rate
        variance = amplitude ** 2 * PULSE_ENERGY / 10.0 ** (ebn0 / 10.0)
        noise = rng.standard_normal(beats) + 1j * rng.standard_normal(beats)
        x += math.sqrt(variance * d / 2.0) * noise
    y = np.convolve(x, cic_weights(d))[d - 1:beats:d]
    return quantize(y)


def quantize(y):
    i = np.clip(np.round(y.real), -LIMIT, LIMIT).astype(int)
    q = np.clip(np.round(y.imag), -LIMIT, LIMIT).astype(int)
    return [(int(a), int(b)) for a, b in zip(i, q)]


# =============================================================================
# Integer estimator, section 4.4
# =============================================================================
def wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def leak(total, term):
    """S' = S + t - floor(S / 16)."""
    return total + term - (total >> 4)


def mag(z):
    a, b = abs(z[0]), abs(z[1])
    return max(a, b) + (min(a, b) >> 1)


def normalise(z):
    """Shift both components left until the highest bit that differs from the
    sign lies just below the sign, and keep the top 16 bits."""
    lead = 0
    for value in z:
        for bit in range(SUM_W - 2, -1, -1):
            if ((value >> bit) & 1) != ((value >> (SUM_W - 1)) & 1):
                lead = max(lead, bit)
                break
    shift = SUM_W - 2 - lead
    return [wrap(value << shift, SUM_W) >> (SUM_W - NORM_W) for value in z]


def cordic(z):
    """Angle of a 24-bit vector in units of pi 2^-19, 20 bits."""
    x, y = normalise(z)
    angle = 0
    if x < 0:
        if y >= 0:
            x, y, angle = y, -x, QUARTER
        else:
            x, y, angle = -y, x, -QUARTER
    for i in range(16):
        if y >= 0:
            x, y, angle = x + (y >> i), y - (x >> i), angle + ATAN[i]
        else:
            x, y, angle = x - (y >> i), y + (x >> i), angle - ATAN[i]
        assert 0 <= x < (1 << (CORDIC_W - 1)) and abs(y) < (1 << (CORDIC_W - 1))
    return wrap(angle, ANGLE_W)


def clear_low(value, bits):
    return (value >> bits) << bits


def combine(rate, a1, a4, a16):
    """Offset u in 2^-20 Rs and the estimate E."""
    u1 = (K_OF_RATE[rate] * a1) >> 2
    u4 = wrap(a4 - (1 << 19), ANGLE_W)
    d4 = u1 - u4 + (1 << 19)
    v4 = u4 + clear_low(d4, 20)
    u16 = a16 >> 2
    d16 = v4 - u16 + (1 << 17)
    u = u16 + clear_low(d16, 18)
    for value in (u1, d4, v4, d16, u):
        assert -(1 << (OFFSET_W - 1)) <= value < (1 << (OFFSET_W - 1)), value
    s = 2 + rate
    estimate = (u + (1 << (s - 1))) >> s
    assert -(1 << (EST_W - 1)) <= estimate < (1 << (EST_W - 1))
    return estimate


def timing_phase(sidx, a_t):
    return ((sidx - 1) * (1 << 22) + 16 * a_t) % (1 << THETA_W)


class Estimator:
    """State of one channel."""

    def __init__(self):
        self.state = WAIT
        self.count = 0
        self.step = 0
        self.hold = 0
        self.guard = False
        self.reference = 0
        self.rising = False
        self.zero()

    def zero(self):
        self.c1 = [0, 0]
        self.c4 = [0, 0]
        self.c16 = [0, 0]
        self.t = [0, 0]
        self.p = 0

    def sample(self, flags, sidx, rate, x, lag1, lag4, lag16):
        """x is z0 and the lags z1, z4 and z16 of the sample."""
        """Returns (valid, busy, settle, freq, theta) of the sample."""
        if flags & CLR or (flags & REACQ and self.state != WAIT):
            self.state = WAIT
            self.count = 0
            self.step = 0
            self.hold = 0
            self.guard = not flags & CLR
            self.zero()
        if flags & CLR:
            self.reference = 0
        if flags & TRACK:
            self.state = IDLE

        if self.state == WAIT:
            self.update(sidx, rate, x, lag1, lag4, lag16)
            self.reference += (self.p >> REFERENCE_SHIFT) - (self.reference >> REFERENCE_SHIFT)
            self.rising = self.p > 2 * self.reference
            assert self.reference < (1 << POWER_W)
            if self.count >= EST_COUNT and self.p < EST_POWER:
                self.hold = EST_HOLD
            elif self.hold > 0 and sidx % 4 == 0:
                self.hold -= 1
            if self.coherent(rate):
                self.state = SOLVE
                self.step = 0
            return 0, 1, 0, 0, 0
        # Outside WAIT R follows 16 abs(z0)^2
        power = x[0] * x[0] + x[1] * x[1]
        self.reference += (power >> 2) - (self.reference >> REFERENCE_SHIFT)
        if self.state == SOLVE:
            if self.step < SOLVE_SAMPLES - 1:
                self.step += 1
                return 0, 1, 0, 0, 0
            freq = combine(rate, cordic(self.c1), cordic(self.c4), cordic(self.c16))
            theta = timing_phase(sidx, cordic(self.t))
            self.state = SETTLE
            self.step = 0
            return 1, 0, 0, freq, theta
        if self.state == SETTLE:
            if self.step == EST_SETTLE[rate] - 1:
                self.state = IDLE
            else:
                self.step += 1
            return 0, 1, 1, 0, 0
        return 0, 0, 0, 0, 0

    def update(self, sidx, rate, x, lag1, lag4, lag16):
        def product(a, b):
            return [a[0] * b[0] + a[1] * b[1], a[1] * b[0] - a[0] * b[1]]

        # After a restarting REACQ a term is zero while it reaches line
        # samples from before the REACQ
        span = BAND_SPAN if rate == 0 else 0

        def guarded(term, lag):
            return [0, 0] if self.guard and self.count < span + lag else term

        power = 0 if self.guard and self.count < span else x[0] * x[0] + x[1] * x[1]
        rotated = [[power, 0], [0, -power], [-power, 0], [0, power]][sidx % 4]
        for total, term in ((self.c1, guarded(product(x, lag1), 1)),
                            (self.c4, guarded(product(x, lag4), 4)),
                            (self.c16, guarded(product(x, lag16), 16)), (self.t, rotated)):
            for k in range(2):
                total[k] = leak(total[k], term[k])
                assert -(1 << (SUM_W - 1)) <= total[k] < (1 << (SUM_W - 1))
        self.p = leak(self.p, power)
        assert 0 <= self.p < (1 << POWER_W)
        self.count = min(self.count + 1, COUNT_MAX)

    def coherent(self, rate):
        limit = COHERENCE_NUM[rate] * self.p
        line = rate != 0 or COHERENCE_DEN * mag(self.t) > LINE_NUM * self.p
        return (self.count >= EST_COUNT and self.p >= EST_POWER and self.hold == 0
                and not self.rising and COHERENCE_DEN * mag(self.c4) > limit
                and COHERENCE_DEN * mag(self.c16) > limit and line)


# =============================================================================
# Streams
# =============================================================================
def band_limit(window, lag):
    """zk at 9.6 kbaud; window[j] is x(n - j)."""
    out = []
    for part in range(2):
        total = sum(h * window[lag + k][part] for k, h in enumerate(BAND))
        out.append(max(-LIMIT, min(LIMIT, (total + 32) >> 6)))
    return tuple(out)


class Stream:
    """Samples of one channel with their lags and expected results."""

    def __init__(self):
        self.lines = []
        self.history = []
        self.sidx = 0
        self.model = Estimator()
        self.results = []

    def play(self, rate, samples, first_flags, truth=None, bound=0, track_from=None, extra=None):
        """Append one segment; returns the sample index of its estimate or None."""
        landed = None
        for k, x in enumerate(samples):
            flags = first_flags if k == 0 else (extra or {}).get(k, 0)
            if track_from is not None and k >= track_from:
                flags |= TRACK
            if flags & CLR:
                self.history = []
                self.sidx = 0
            elif self.lines:
                self.sidx = (self.sidx + 1) % (1 << 16)
            window = [x] + self.history[::-1] + [(0, 0)] * (32 - len(self.history))
            if rate == 0:
                z = [band_limit(window, lag) for lag in LAGS]
            else:
                z = [window[lag] for lag in LAGS]
            valid, busy, settle, freq, theta = self.model.sample(flags, self.sidx, rate, *z)
            expect = valid | busy << 1 | settle << 2
            judged = valid and truth is not None and bound > 0
            self.lines.append([flags, self.sidx, rate] + [v for pair in z for v in pair]
                              + [expect, freq, theta, truth if judged else 0,
                                 bound if judged else 0])
            self.history = (self.history + [x])[-32:]
            if valid:
                landed = k
                if truth is not None:
                    self.results.append((rate, truth, freq, bound))
        return landed


def truth_units(offset_hz):
    return int(round(offset_hz / UNIT))


def bound_units(rate, fraction):
    return int(round(fraction * RATES[rate] / UNIT))


def burst_segment(stream, rng, rate, offset_hz, ppm, ebn0, level, bound, flags=CLR,
                  lead=None, symbols=48, track_after=None):
    if lead is None:
        lead = int(rng.integers(16, 80))
    samples = segment_signal(rng, rate, lead, symbols, offset_hz, ppm, ebn0, level)
    track_from = None
    if track_after is not None:
        track_from = lead + track_after
    return stream.play(rate, samples, flags, truth_units(offset_hz), bound_units(rate, bound),
                       track_from)


def noise_segment(stream, rng, rate, count, level, flags, track_from=None):
    samples = segment_signal(rng, rate, count, 0, 0.0, 0.0, 10.0, level)
    stream.play(rate, samples, flags, track_from=track_from)


def offsets_of(rate, rng, count):
    limit = min(2400.0, RATES[rate])
    values = list(rng.uniform(-limit, limit, count))
    return values + [-limit, limit]


# Error bounds in units of the symbol rate
BOUND_CLEAN = 0.01
BOUND_NOISY = 0.04


def clean_set(seed, streams):
    """High SNR bursts over the offset range, all rates, clear at each burst."""
    rng = np.random.default_rng(seed)
    out = [Stream() for _ in range(streams)]
    jobs = []
    for rate in RATES:
        fixed = [-2400.0, -1200.0, -300.0, 0.0, 150.0, 700.0, 1900.0, 2400.0]
        # Near the edges of the range: 0.5 Rs at 9.6 kbaud, 2 Rs otherwise,
        # where C1 reads low behind the CIC at 2.4 kbaud
        if rate == 0:
            large = [-0.4 * RATES[rate], -0.3 * RATES[rate], 0.35 * RATES[rate]]
        else:
            large = [-1.6 * RATES[rate], -0.95 * RATES[rate], 0.45 * RATES[rate],
                     0.95 * RATES[rate], 1.6 * RATES[rate]]
        for k, offset in enumerate(fixed + large):
            if abs(offset) > 1.1 * RATES[rate] and rate == 2:
                continue
            jobs.append((rate, offset, 100.0 if k % 2 == 0 else -100.0,
                         LEVEL if k % 3 != 2 else LEVEL / 10.0))
    for k, (rate, offset, ppm, level) in enumerate(jobs):
        burst_segment(out[k % streams], rng, rate, offset, ppm, 30.0, level, BOUND_CLEAN)
    return out


def noisy_set(seed, streams, bursts, level):
    """10 dB Eb/N0 bursts at random offsets within 2.4 kHz, clear or reacquire."""
    rng = np.random.default_rng(seed)
    out = [Stream() for _ in range(streams)]
    for k in range(bursts):
        rate = k % 3
        stream = out[(k // 3) % streams]
        offset = rng.uniform(-1.0, 1.0) * min(2400.0, RATES[rate])
        flags = CLR if not stream.lines or rng.random() < 0.5 else REACQ
        burst_segment(stream, rng, rate, offset, rng.uniform(-100.0, 100.0), 10.0, level,
                      BOUND_NOISY, flags)
    return out


def events_set(seed, streams):
    """Reacquires in and after WAIT, TRACK, cuts around the estimate, noise
    alone, full-scale input and rate changes."""
    rng = np.random.default_rng(seed)
    out = [Stream() for _ in range(streams)]
    for k, stream in enumerate(out):
        rate = k % 3
        noise_segment(stream, rng, rate, 8, LEVEL, CLR)
        for round_index in range(6):
            offset = rng.uniform(-1.0, 1.0) * min(2400.0, RATES[rate])
            ppm = rng.uniform(-100.0, 100.0)
            kind = (k + round_index) % 6
            if kind == 0:
                # A reacquire in WAIT keeps the sums, one after the estimate restarts them
                noise_segment(stream, rng, rate, 30, LEVEL, REACQ)
                burst_segment(stream, rng, rate, offset, ppm, 20.0, LEVEL, BOUND_NOISY, REACQ)
                burst_segment(stream, rng, rate, -offset, ppm, 20.0, LEVEL, BOUND_NOISY, REACQ)
            elif kind == 1:
                # TRACK in WAIT, then a reacquire
                burst_segment(stream, rng, rate, offset, ppm, 20.0, LEVEL, BOUND_NOISY, CLR,
                              track_after=int(rng.integers(0, 60)))
                burst_segment(stream, rng, rate, -offset, ppm, 20.0, LEVEL, BOUND_NOISY, REACQ)
            elif kind == 2:
                # Cut around the estimate by a clear or a reacquire
                probe = Stream()
                probe.model = Estimator()
                lead = int(rng.integers(16, 60))
                samples = segment_signal(rng, rate, lead, 48, offset, ppm, 20.0, LEVEL)
                landed = probe.play(rate, samples, CLR)
                cut = len(samples) if landed is None else landed + int(rng.integers(-3, 4))
                stream.play(rate, samples[:max(cut, 1)], CLR)
                next_flags = CLR if rng.random() < 0.5 else REACQ
                burst_segment(stream, rng, rate, offset, ppm, 20.0, LEVEL, BOUND_NOISY,
                              next_flags)
            elif kind == 3:
                # TRACK during SOLVE or SETTLE
                burst_segment(stream, rng, rate, offset, ppm, 20.0, LEVEL, BOUND_NOISY, CLR,
                              lead=20, track_after=int(rng.integers(28, 50)))
            elif kind == 4:
                # Noise alone, full scale, and a burst without noise behind
                # zero samples
                noise_segment(stream, rng, rate, 300, LEVEL, CLR)
                full = [(LIMIT, -LIMIT) if (j // 2) % 2 else (-LIMIT, LIMIT) for j in range(80)]
                stream.play(rate, full, REACQ)
                stream.play(rate, [(LIMIT, LIMIT)] * 60, CLR)
                burst_segment(stream, rng, rate, offset, ppm, None, LEVEL, BOUND_NOISY, CLR,
                              lead=60, track_after=100)
                # The frame ends in a REACQ and the input falls silent, so the
                # sums decay to their residues
                stream.play(rate, [(0, 0)] * 200, REACQ)
            else:
                # Rate change with the clear
                rate = (rate + 1) % 3
                offset = rng.uniform(-1.0, 1.0) * min(2400.0, RATES[rate])
                burst_segment(stream, rng, rate, offset, ppm, 20.0, LEVEL / 4.0, BOUND_NOISY,
                              CLR)
    return out


def race_set(seed, streams):
    """A REACQ or a clear from 12 samples before the coherent sample to 24
    after it, through SOLVE, the estimate and SETTLE."""
    rng = np.random.default_rng(seed)
    out = [Stream() for _ in range(streams)]
    for k, offset in enumerate(range(-12, 25)):
        stream = out[k % streams]
        rate = k % 3
        freq = rng.uniform(-1.0, 1.0) * min(2400.0, RATES[rate])
        samples = segment_signal(rng, rate, int(rng.integers(40, 80)), 48, freq,
                                 rng.uniform(-100.0, 100.0), 10.0, LEVEL)
        probe = Stream()
        landed = probe.play(rate, samples, CLR)
        if landed is None:
            continue
        coherent = landed - SOLVE_SAMPLES
        flags = CLR if k % 4 == 3 else REACQ
        stream.play(rate, samples, CLR, truth_units(freq), bound_units(rate, BOUND_NOISY),
                    extra={coherent + offset: flags})
    return out


# Rise streams: the transmitter's pulse spans 12 symbols each side, and the
# noise floor lies 30 dB below the burst, above EST_POWER
TAIL_SPAN = 12
TAIL_EBN0 = 30.0


def tail_set(seed, streams):
    """Strong bursts over a low noise floor, after a long floor, shortly
    after a clear and shortly after a restarting reacquire, and bursts back
    to back whose reacquire falls in the preamble of the second."""
    rng = np.random.default_rng(seed)
    out = [Stream() for _ in range(streams)]
    for k in range(8 * streams):
        rate = k % 3
        stream = out[(k // 3) % streams]
        offset = rng.uniform(-1.0, 1.0) * min(2400.0, RATES[rate])
        ppm = rng.uniform(-100.0, 100.0)
        kind = (k // 3) % 4
        truth, bound = truth_units(offset), bound_units(rate, BOUND_NOISY)
        if kind == 3:
            samples = segment_signal(rng, rate, 40, 48, -offset, ppm, TAIL_EBN0, LEVEL)
            stream.play(rate, samples, CLR, truth_units(-offset), bound)
            lead = int(rng.integers(0, 8))
            samples = segment_signal(rng, rate, lead, 48, offset, ppm, TAIL_EBN0, LEVEL)
            reacquire = lead + SPS * int(rng.integers(0, 5))
            stream.play(rate, samples, 0, truth, bound, extra={reacquire: REACQ})
            continue
        if kind == 0:
            lead, flags = int(rng.integers(200, 300)), CLR
        elif kind == 1:
            lead, flags = int(rng.integers(0, 24)), CLR
        else:
            lead, flags = int(rng.integers(0, 24)), REACQ if stream.lines else CLR
        samples = segment_signal(rng, rate, lead + TAIL_SPAN * SPS, 48, offset, ppm, TAIL_EBN0,
                                 LEVEL, span=TAIL_SPAN)
        stream.play(rate, samples, flags, truth, bound)
        # A reacquire restarts the channel only after its estimate
        if stream.model.state == WAIT:
            stream.play(rate, [(0, 0)] * 8, CLR)
    return out


def write(path, streams):
    with open(path, "w") as handle:
        handle.write("# Generated by dv/unit/freq_est/gen_vectors.py, do not edit\n")
        handle.write("streams %d\n" % len(streams))
        for stream in streams:
            handle.write("stream %d\n" % len(stream.lines))
            for line in stream.lines:
                handle.write(" ".join(str(v) for v in line) + "\n")


def report(name, streams):
    lines = []
    for rate in RATES:
        results = [r for s in streams for r in s.results if r[0] == rate]
        if not results:
            continue
        rs = RATES[rate] / UNIT
        errors = np.array([(freq - truth) / rs for _, truth, freq, _ in results])
        outside = sum(abs(freq - truth) > bound for _, truth, freq, bound in results)
        lines.append("%s rate %d: %d estimates, rms %.4f, max %.4f of Rs, %d outside the bound"
                     % (name, rate, len(results), math.sqrt(np.mean(errors ** 2)),
                        np.abs(errors).max(), outside))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=os.path.join(ROOT, "dv", "tests", "cases", "freq_est"))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    sets = [("clean", clean_set(31, 4)),
            ("noise_10db", noisy_set(32, 8, 96, LEVEL)),
            ("noise_10db_low", noisy_set(33, 3, 24, LEVEL / 10.0)),
            ("events", events_set(34, 6)),
            ("race", race_set(35, 4)),
            ("tail", tail_set(36, 4))]
    for name, streams in sets:
        write(os.path.join(args.out, name + ".txt"), streams)
        for line in report(name, streams):
            print(line)


if __name__ == "__main__":
    main()
