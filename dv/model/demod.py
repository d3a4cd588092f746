# ============================================================================
# demod.py : floating-point reference demodulator
# ============================================================================
"""Floating-point model of the demodulation algorithm, many channels at once.

Every array holds one entry per independent channel, and the model steps all
of them one input beat at a time. Levels and gains follow the demodulation
algorithm description: 256 rms per component after the AGC, 64 rms at the
filter input, filter gains 8 (matched), 4 (narrow pair) and 16 (wide pair).
Arithmetic is floating point, so word lengths, tables and rounding are not
modelled. OPTIONS holds departures from the description that the model can
measure; all are off by default.
"""

import numpy as np

import airframe

FULL_SCALE = 2047.0
TAPS = 33
HALF = 16
SYMBOL_NOMINAL = 2896.0          # symbol amplitude at the AGC level, LSB
TIMING_INTEG_LIMIT = 2.0 ** -9   # timing integrator, cycle per 4-sps sample

PARAMS = dict(
    agc_target=256.0, agc_fast=2.0 ** -3, agc_slow=2.0 ** -8, agc_drop_run=8,
    blank_factor=16.0, blank_floor=4.0, blank_hold=2, gain_max=351.0,
    freq_limit=6144.0, sq_level=60, sync_err=1, dot_run=8,
    search_timeout=128, frame_timeout=16, slip_window=32, lock_alpha=1 / 16,
    lock_on=0.5, lock_off=0.25, pll_integ_limit=2.0 * np.pi / 8,
)

# Loop gains. FLL: fraction of the frequency error removed per 4-sps sample
# on random data at small offsets. Timing: cycle per LSB of the timing error
# (proportional) and cycle per sample per LSB (integral). PLL: radian per
# radian at the nominal symbol amplitude.
GAINS = dict(
    fll_acq_narrow=1 / 105, fll_acq_wide=1 / 54, fll_track=1 / 840,
    tim_kp_acq=2.0 ** -17, tim_ki_acq=2.0 ** -30,
    tim_kp_track=2.0 ** -21, tim_ki_track=2.0 ** -32,
    pll_kp_acq=0.278, pll_ki_acq=0.0347, pll_kp_track=0.069, pll_ki_track=0.0022,
)

# fll_pair_9k6: band-edge pair of the FLL in acquisition at 9.6 kbaud
# search_from_dots: a dotting run restarts the 128-symbol search timer
# freq_preset: carrier word loaded at every REACQ, with the FLL held (ideal
# frequency acquisition)
OPTIONS = dict(fll_pair_9k6="narrow", search_from_dots=False, freq_preset=None)


# ----------------------------------------------------------------------------
# Filters
# ----------------------------------------------------------------------------

def rrc_taps():
    t = np.arange(-HALF, HALF + 1) / 4.0
    beta = 0.25
    h = np.empty(TAPS)
    for k, x in enumerate(t):
        if x == 0:
            h[k] = 1 - beta + 4 * beta / np.pi
        elif abs(abs(x) - 1 / (4 * beta)) < 1e-12:
            h[k] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                        + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
        else:
            h[k] = ((np.sin(np.pi * x * (1 - beta)) + 4 * beta * x * np.cos(np.pi * x * (1 + beta)))
                    / (np.pi * x * (1 - (4 * beta * x) ** 2)))
    return h


def band_edge_taps(f0, width):
    t = np.arange(-HALF, HALF + 1) / 4.0
    denominator = 1 - 4 * width ** 2 * t ** 2
    edge = np.abs(denominator) < 1e-12
    lobe = np.where(edge, np.pi / 4, np.cos(np.pi * width * t) / np.where(edge, 1, denominator))
    return lobe * np.cos(2 * np.pi * f0 * t), lobe * np.sin(2 * np.pi * f0 * t)


# Taps are stored so that index 0 multiplies the newest input, which is
# h(-16) in y(k) = sum h(n) x(k - 16 - n).
MF = rrc_taps() * 8.0
NARROW = tuple(taps * 4.0 for taps in band_edge_taps(0.5, 0.5))
WIDE = tuple(taps * 16.0 for taps in band_edge_taps(1.0, 1.5))

# FLL detector slope on random data, 4 Im(A conj B) per frequency word at
# one beat per 4-sps sample (calibrate() fills it in)
SCALE = dict(fll_narrow=None, fll_wide=None)


def cic_weights(decimation):
    box = np.ones(decimation)
    return np.convolve(box, box) / decimation ** 2


def calibrate():
    """FLL detector slopes on a noise-free random-data signal at 64 rms."""
    rng = np.random.default_rng(7)
    symbols = rng.choice([-1.0, 1.0], 4000)
    upsampled = np.zeros(len(symbols) * 4)
    upsampled[::4] = symbols
    x = np.convolve(upsampled, rrc_taps())[HALF:HALF + len(upsampled)]
    x *= 64.0 * np.sqrt(2.0) / np.std(x)
    t = np.arange(len(x))
    for name, pair in (("fll_narrow", NARROW), ("fll_wide", WIDE)):
        slopes = []
        for freq in (-64.0, 64.0):
            y = x * np.exp(2j * np.pi * freq * t / 65536.0)
            a = np.convolve(y, pair[0])[TAPS:len(y)]
            b = np.convolve(y, pair[1])[TAPS:len(y)]
            slopes.append(np.mean(4 * np.imag(a * np.conj(b))) / freq)
        SCALE[name] = float(np.mean(slopes))
    return SCALE


def bit_errors(a, b):
    return bin(a ^ b).count("1")


# ----------------------------------------------------------------------------
# Demodulator
# ----------------------------------------------------------------------------

class Demodulator:
    def __init__(self, count, rate, gains=None, params=None, options=None):
        if SCALE["fll_narrow"] is None:
            calibrate()
        self.count = count
        self.rate = rate
        self.decimation = 1 << rate
        self.g = dict(GAINS, **(gains or {}))
        self.p = dict(PARAMS, **(params or {}))
        self.o = dict(OPTIONS, **(options or {}))
        self.beat = 0
        self.weights = cic_weights(self.decimation)
        zeros = lambda dtype=float: np.zeros(count, dtype=dtype)

        # AGC
        self.power = zeros()
        self.low_count = zeros(int)
        self.low_sum = zeros()
        self.blank_count = zeros(int)
        self.blank_exempt = zeros(bool)
        self.squelch = zeros(bool)
        self.rssi = np.full(count, -128.0)
        self.track = zeros(bool)

        # derotator, decimator, filters
        self.freq = zeros()
        self.phase = zeros()
        self.corrections = [zeros() for _ in range(3)]
        self.cic_line = np.zeros((count, 2 * self.decimation - 1), dtype=complex)
        self.line = np.zeros((count, TAPS), dtype=complex)

        # timing
        self.theta = zeros()
        self.tim_integ = zeros()
        self.line_power = zeros()
        self.mf_history = np.zeros((count, 4), dtype=complex)
        self.pending = [np.full(count, -1.0), np.full(count, -1.0)]

        # PLL
        self.pll_phase = zeros()
        self.pll_integ = zeros()
        self.amplitude = zeros()
        self.metric = zeros()
        self.evm = zeros()
        self.symbols = zeros(int)
        self.slip_ref = zeros()
        self.locked = zeros(bool)
        self.snr = zeros()

        self.sync = [FrameSync(self.p, self.o) for _ in range(count)]
        self.frames = [[] for _ in range(count)]
        self.events = [[] for _ in range(count)]
        self.lock_beats = [[] for _ in range(count)]
        self.reacquire(np.ones(count, dtype=bool))

    def reacquire(self, mask):
        self.track[mask] = False
        preset = self.o["freq_preset"]
        self.freq[mask] = 0.0 if preset is None else np.broadcast_to(preset, self.count)[mask]
        self.phase[mask] = 0.0
        for correction in self.corrections:
            correction[mask] = 0.0
        self.theta[mask] = 0.0
        self.tim_integ[mask] = 0.0
        self.pending[0][mask] = -1.0
        self.pending[1][mask] = -1.0
        for array in (self.pll_phase, self.pll_integ, self.amplitude, self.metric,
                      self.evm, self.slip_ref):
            array[mask] = 0.0
        self.symbols[mask] = 0
        self.locked[mask] = False

    # ------------------------------------------------------------------------
    # Beat rate
    # ------------------------------------------------------------------------

    def agc(self, x):
        p = self.p
        power = np.abs(x) ** 2
        level = self.power

        # gain, RSSI and squelch from P before this beat's update
        rssi = np.where(level > 0, np.round(10 * np.log10(np.maximum(level, 1e-30)
                                                          / (2 * FULL_SCALE ** 2))), -128.0)
        self.rssi = rssi
        self.squelch = np.where(self.squelch, rssi > -p["sq_level"] - 3, rssi >= -p["sq_level"])
        gain = np.minimum(p["agc_target"] / np.sqrt(np.maximum(level, 1e-30) / 2.0), p["gain_max"])

        # impulse blanking; the beat after a hold is never an impulse
        holding = self.blank_count > 0
        threshold = p["blank_factor"] * np.maximum(level, p["blank_floor"])
        impulse = (power > threshold) & ~self.blank_exempt & ~holding
        blank = impulse | holding
        self.blank_count = np.where(impulse, p["blank_hold"], np.maximum(self.blank_count - 1, 0))
        self.blank_exempt = holding & (self.blank_count == 0)

        # power estimate: attack, reload after a run of low beats, decay
        update = ~blank & ~self.track
        low = update & (16 * power < level)
        self.low_count = np.where(low, self.low_count + 1, np.where(update, 0, self.low_count))
        self.low_sum = np.where(low, self.low_sum + power, np.where(update, 0.0, self.low_sum))
        reload = low & (self.low_count >= p["agc_drop_run"])
        new = np.where(power > level, level + p["agc_fast"] * (power - level),
                       np.where(reload, self.low_sum / np.maximum(self.low_count, 1),
                                level - p["agc_slow"] * (level - power)))
        self.power = np.where(update, new, level)
        restart = reload | self.track
        self.low_count[restart] = 0
        self.low_sum[restart] = 0.0

        y = np.where(blank, 0.0, x) * gain
        return np.clip(y.real, -FULL_SCALE, FULL_SCALE) + 1j * np.clip(y.imag, -FULL_SCALE, FULL_SCALE)

    def step(self, x):
        """One input beat of every channel; x is the complex I + jQ input."""
        position = self.beat % self.decimation
        if position == 0:
            self.freq = np.clip(self.freq + self.corrections.pop(0),
                                -self.p["freq_limit"], self.p["freq_limit"])
            self.corrections.append(np.zeros(self.count))
        y = self.agc(x) * np.exp(-2j * np.pi * self.phase / 65536.0)
        self.phase = np.mod(self.phase + self.freq, 65536.0)
        self.cic_line = np.roll(self.cic_line, 1, axis=1)
        self.cic_line[:, 0] = y
        self.beat += 1
        if position == self.decimation - 1:
            self.sample(np.clip((self.cic_line @ self.weights) / 4.0, -511, 511))

    # ------------------------------------------------------------------------
    # 4-sps rate
    # ------------------------------------------------------------------------

    def sample(self, x):
        g = self.g
        self.line = np.roll(self.line, 1, axis=1)
        self.line[:, 0] = x
        mf = self.line @ MF
        a_narrow, b_narrow = self.line @ NARROW[0], self.line @ NARROW[1]

        # FLL correction, applied three samples later
        slope = self.decimation
        e_narrow = 4 * np.imag(a_narrow * np.conj(b_narrow)) / (SCALE["fll_narrow"] * slope)
        wide = self.rate > 0 or self.o["fll_pair_9k6"] == "wide"
        if wide:
            a_wide, b_wide = self.line @ WIDE[0], self.line @ WIDE[1]
            e_acq = 4 * np.imag(a_wide * np.conj(b_wide)) / (SCALE["fll_wide"] * slope)
            gain_acq = g["fll_acq_wide"]
        else:
            e_acq, gain_acq = e_narrow, g["fll_acq_narrow"]
        if self.o["freq_preset"] is None:
            self.corrections[-1] = np.where(self.track, g["fll_track"] * e_narrow, gain_acq * e_acq)

        # timing error from the narrow pair, normalized by its average power
        line = (a_narrow + 1j * b_narrow) * np.conj(a_narrow - 1j * b_narrow)
        power = (np.abs(a_narrow) ** 2 + np.abs(b_narrow) ** 2) / 256.0
        shift = np.maximum(np.floor(np.log2(np.maximum(self.line_power, 1.0))) - 4, 0)
        error = np.imag(line * np.exp(-2j * np.pi * self.theta)) / 2.0 ** shift * 2047 / 4096
        self.line_power += np.where(power > self.line_power, (power - self.line_power) / 4,
                                    (power - self.line_power) / 32)
        kp = np.where(self.track, g["tim_kp_track"], g["tim_kp_acq"])
        ki = np.where(self.track, g["tim_ki_track"], g["tim_ki_acq"])
        self.tim_integ = np.clip(self.tim_integ + ki * error, -TIMING_INTEG_LIMIT, TIMING_INTEG_LIMIT)
        previous = self.theta
        self.theta = previous + 0.25 + kp * error + self.tim_integ

        self.mf_history = np.roll(self.mf_history, 1, axis=1)
        self.mf_history[:, 0] = mf

        # The NCO passes the symbol centre between samples n and n + 1. The
        # cubic needs n - 1 to n + 2, so the symbol is formed two samples on.
        ready = self.pending[1] >= 0
        if ready.any():
            self.symbol(np.flatnonzero(ready), self.pending[1][ready])
        self.pending[1] = self.pending[0]
        self.pending[0] = np.full(self.count, -1.0)
        crossed = np.floor(self.theta) > np.floor(previous)
        mu = (np.floor(self.theta) - previous) / np.maximum(self.theta - previous, 1e-9)
        self.pending[0][crossed] = np.clip(mu[crossed], 0.0, 1.0 - 1e-9)
        self.theta = np.mod(self.theta, 1.0)

    # ------------------------------------------------------------------------
    # Symbol rate
    # ------------------------------------------------------------------------

    def symbol(self, index, mu):
        g = self.g
        p = self.p
        h = self.mf_history[index]
        xm1, x0, x1, x2 = h[:, 3], h[:, 2], h[:, 1], h[:, 0]
        c1 = -xm1 / 3 - x0 / 2 + x1 - x2 / 6
        c2 = xm1 / 2 - x0 + x1 / 2
        c3 = -xm1 / 6 + x0 / 2 - x1 / 2 + x2 / 6
        y = ((c3 * mu + c2) * mu + c1) * mu + x0

        # rotation, decision, loop
        track = self.track[index]
        y = y * np.exp(-1j * self.pll_phase[index])
        decision = np.where(y.real > 0, 1.0, -1.0)
        error = decision * y.imag / SYMBOL_NOMINAL
        kp = np.where(track, g["pll_kp_track"], g["pll_kp_acq"])
        ki = np.where(track, g["pll_ki_track"], g["pll_ki_acq"])
        limit = p["pll_integ_limit"]
        self.pll_integ[index] = np.clip(self.pll_integ[index] + ki * error, -limit, limit)
        self.pll_phase[index] += kp * error + self.pll_integ[index]

        # averages, lock and SNR
        n = self.symbols[index]
        weight = 2.0 ** -np.minimum(8, np.floor(np.log2(n + 1)))
        amplitude = self.amplitude[index]
        self.evm[index] += ((np.abs(y.real) - np.floor(amplitude)) ** 2 + y.imag ** 2
                            - self.evm[index]) * weight
        self.amplitude[index] += (np.abs(y.real) - amplitude) * weight
        self.metric[index] += (np.abs(y.real) - np.abs(y.imag) - self.metric[index]) * p["lock_alpha"]
        self.symbols[index] = np.minimum(n + 1, 255)
        was = self.locked[index]
        locked = np.where(was, ~(self.metric[index] < p["lock_off"] * self.amplitude[index]),
                          self.metric[index] > p["lock_on"] * self.amplitude[index])
        self.locked[index] = locked
        self.snr[index] = 10 * np.log10(np.maximum(self.amplitude[index], 1e-9) ** 2
                                        / np.maximum(self.evm[index], 1e-9))

        # slip against the phase that the integrator predicts
        predicted = self.slip_ref[index] + self.pll_integ[index]
        offset = np.angle(np.exp(1j * (self.pll_phase[index] - predicted)))
        slip = track & (np.abs(offset) > np.pi / 2)
        self.slip_ref[index] = np.where(track & ~slip, predicted + offset / p["slip_window"],
                                        self.pll_phase[index])

        beat = self.beat - 1
        for k, ch in enumerate(index):
            if locked[k] and not was[k]:
                self.lock_beats[ch].append(beat)
            event = self.sync[ch].symbol(int(decision[k] > 0), bool(self.squelch[ch]),
                                         bool(locked[k]), bool(slip[k]), beat)
            if event is None:
                continue
            self.events[ch].append((event if isinstance(event, str) else "frame", beat))
            if event == "start":
                self.track[ch] = True
                self.sync[ch].header = dict(freq=self.residual_freq(ch), rssi=int(self.rssi[ch]))
                continue
            if isinstance(event, dict):
                event["snr"] = float(self.snr[ch])
                self.frames[ch].append(event)
            mask = np.zeros(self.count, dtype=bool)
            mask[ch] = True
            self.reacquire(mask)

    def residual_freq(self, ch):
        turns = self.pll_integ[ch] / (2 * np.pi)
        return self.freq[ch] + turns * 9600.0 / self.decimation * 65536.0 / 38400.0


# ----------------------------------------------------------------------------
# Frame synchronizer, one channel
# ----------------------------------------------------------------------------

class FrameSync:
    def __init__(self, params, options):
        self.p = params
        self.o = options
        self.state = "idle"
        self.clear_history()

    def clear_history(self):
        self.history = 0
        self.dots = 0
        self.run = 0
        self.count = 0

    def symbol(self, bit, squelch, locked, slip, beat):
        """Returns None, "start", a frame dict, or the reason of a REACQ."""
        p = self.p
        self.run = self.run + 1 if self.count and bit != (self.history & 1) else 1
        self.count += 1
        self.history = ((self.history << 1) | bit) & 0x7FFFF
        dotting = self.run >= max(p["dot_run"], 4)
        self.dots = ((self.dots << 1) | int(dotting)) & 0x7FFFF

        if self.state == "frame":
            return self.frame_symbol(bit, squelch, locked, slip)

        if self.state == "idle" and (squelch or dotting):
            self.state = "search"
            self.searched = 0
        if self.state != "search":
            return "timeout" if slip else None
        self.searched += 1
        if dotting and self.o["search_from_dots"]:
            self.searched = 1

        errors = min(p["sync_err"], 3)
        window = self.history & 0xFFFF
        polarity = None
        if min(bit_errors(window, 0x5555), bit_errors(window, 0xAAAA)) > errors:
            for q in (16, 17, 18):
                if not (self.dots >> q) & 1:
                    continue
                old = (self.history >> q) & 1
                if bit_errors(window, airframe.SYNC_WORD) <= errors and old == q % 2:
                    polarity = 0
                elif bit_errors(window, airframe.SYNC_WORD ^ 0xFFFF) <= errors and old != q % 2:
                    polarity = 1
        if polarity is not None and squelch and locked:
            self.state = "frame"
            self.inverted = polarity
            self.bits = []
            self.bad = 0
            self.timestamp = beat
            return "start"
        if slip or self.searched >= p["search_timeout"]:
            self.state = "idle"
            self.clear_history()
            return "timeout"
        return None

    def frame_symbol(self, bit, squelch, locked, slip):
        p = self.p
        self.bad = 0 if squelch and locked else self.bad + 1
        if slip:
            return self.end("slip")
        if self.bad >= p["frame_timeout"]:
            return self.end("lost")
        self.bits.append(bit ^ self.inverted)
        if len(self.bits) == 8:
            self.length = int("".join(map(str, self.bits)), 2)
            if self.length > airframe.MAX_LENGTH:
                return self.end("length")
        if len(self.bits) > 8 and len(self.bits) == 8 * (self.length + 3):
            body = np.packbits(np.array(self.bits, dtype=np.uint8)).tobytes()
            frame = dict(length=self.length, payload=body[1:1 + self.length],
                         crc_err=int(airframe.crc16(body) != 0), inverted=self.inverted,
                         timestamp=self.timestamp, **self.header)
            return self.end(frame)
        return None

    def end(self, outcome):
        self.state = "idle"
        self.clear_history()
        return outcome
