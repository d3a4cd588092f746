# ============================================================================
# demod.py : floating-point reference demodulator
# ============================================================================
"""Floating-point model of the demodulation algorithm, many channels at once.

Every array holds one entry per independent channel, and the model steps all
of them one input beat at a time. Levels and gains follow the demodulation
algorithm description: 256 rms per component after the AGC, 64 rms at the
filter input, filter gains 8 (matched), 4 (narrow pair) and 16 (wide pair).
Arithmetic is floating point, so word lengths, tables and rounding are not
modelled. OPTIONS selects the measures of the acquisition one by one; the
defaults follow the description, and PREVIOUS restores the acquisition it
replaced.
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
    blank_factor=16.0, blank_floor=4.0, blank_hold=2, agc_step_run=8, gain_max=351.0,
    freq_limit=6144.0, sq_level=60, sync_err=1, dot_run=8,
    search_timeout=128, frame_timeout=16, slip_window=32, lock_alpha=1 / 16, slip_alpha=1 / 4,
    lock_on=0.5, lock_off=0.25, pll_integ_limit=2.0 * np.pi / 8, evm_ref_g=3, evm_reject=6.0,
    evm_hold=1, hold_amplitude=True, acquisition_count=31, average_lsb=None,
)

# The PLL averages with outliers above 8 V, without holds and without the
# limit of the symbol count before sync found
EVM_PREVIOUS = dict(evm_reject=8.0, evm_hold=0, hold_amplitude=False, acquisition_count=511)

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

# Carrier estimator: leak of the sums, coherence thresholds over the power
# sum, smallest count of samples before an estimate, samples blanked after it,
# power step over the slow power reference and its leak, and leak of the
# in-band power. Normalised PLL: gains in radian per radian at any level.
SLIDING = dict(
    leak=2.0 ** -4, leak_c1=2.0 ** -4, coherence_c4=9 / 16, coherence_c16=9 / 16, min_count=24,
    min_power=256 / 16, hold=16, rise=2.0, reference_leak=2.0 ** -6,
    coherence_band=12 / 16, coherence_t=4 / 16,
    settle={1: 21, 2: 22, 4: 22}, squelch_leak=2.0 ** -6,
)

# Band limit of the estimator and burst detector inputs at D = 1: nine line
# taps, sum 64, centre four samples behind the newest
BAND_TAPS = np.array([-3, -4, 4, 20, 30, 20, 4, -4, -3]) / 64.0

# Mean power gain of the band limit on the preamble tail and sync word that
# the in-band power holds at sync found, in 1/256 dB, taken out of RSSI
BAND_GAIN_LOG = 179

# Band limit of the RSSI at every rate: x(n) and the 32 line samples, index 0
# the newest, symmetric about x(n - 16), sum 256. The taps are a least-squares
# fit to one up to 0.5 Rs and to zero from 0.7 Rs, printed by
# rtl/gen/gen_burst_taps.py. A neighbour whose carrier lies 11 kHz or more
# from the burst's at 9.6 kbaud is stopped with its roll-off.
BURST_TAPS = np.array([1, 1, 1, -2, -3, -3, 1, 6, 7, 2, -8, -15, -10, 9, 38, 65, 76, 65, 38, 9,
                       -10, -15, -8, 2, 7, 6, 1, -3, -3, -2, 1, 1, 1]) / 256.0

# Offset taken out of the RSSI behind BURST_TAPS, in 1/256 dB, by decimation:
# the mean power gain of BURST_TAPS on what the average holds at sync found
# (-78, -131 and -144, printed by rtl/gen/gen_burst_taps.py) and the bias of
# the gain average at 10 dB Es/N0. RSSI is read behind BURST_TAPS at the
# decimations of BURST_RATES.
BURST_GAIN_LOG = {1: -163, 2: -216, 4: -229}
BURST_RATES = (1, 2, 4)

# In-band power at D = 2 and 4: abs(z)^2 plus LAG_WEIGHT times the lag-one
# product Re z(n) conj z(n - 1), which cancels the noise that the decimator
# passes outside the occupied band. LAG_GAIN_LOG is its gain on the preamble
# tail and sync word in 1/256 dB, taken out of RSSI.
LAG_WEIGHT = 3.0
LAG_GAIN_LOG = 1357

# RSSI refers the in-band power to the input through the AGC gain in dB
# averaged with this leak, the time constant of the power averages, so that
# the gain of one beat does not scatter it. The average restarts at a gain
# more than GAIN_STEP_DB below it, so that the drop of the gain at the start
# of a burst does not stay in it. A rise does not restart it, because the AGC
# raises the gain for a sample or two where the envelope of a burst dips.
GAIN_LEAK = 2.0 ** -6
GAIN_STEP_DB = 6.0

EVENT_DELAY = 8                  # beats from the event's symbol to its sample
NORMALISED = dict(
    kp_acq=2 * np.pi * 2.0 ** -4, ki_acq=2 * np.pi * 2.0 ** -8,
    kp_track=2 * np.pi * 2.0 ** -6, ki_track=2 * np.pi * 2.0 ** -11, amp_g=4,
)

# estimator: "sliding" (leaky sums judged on every sample), "window"
# (squelch-aligned window of the previous description) or "none"
# freq_preset: carrier word loaded at every REACQ, with the FLL held (ideal
# frequency acquisition)
# search_from_dots: a dotting run restarts the search timer
# inband_squelch: squelch and RSSI from the in-band power at 4 sps
# timing_preset: timing phase loaded with the carrier estimate
# pll_normalised: PLL error scaled by its amplitude estimate, restarted by
# the settling symbols
# sync_on_lock: sync found also needs LOCK
# fll_wide_rates: rates at which the wide pair serves the FLL in acquisition
# search_from_estimate: the settling symbols restart the search timer
# fll_acq: FLL in acquisition mode, "acq" (acquisition gain), "track"
# (tracking gain and narrow pair) or "hold" (no correction)
# fll_scale: factor on the FLL correction (0 holds the FLL after the estimate)
# fll_track_scale: further factor on the FLL correction while TRACK is high
# (0 holds the FLL in tracking, 1 tracks at the acquisition gain)
# timing_wait: True lets the timing error drive the proportional path while
# the estimator waits, zero only in SETTLE and at the estimate, with the
# integrator held whenever the estimator is busy; "loop" runs the integrator
# in WAIT too; False holds both whenever the estimator is busy
# timing_track_idle: the timing loop takes its tracking gains once the
# estimator is idle after an estimate, not only from TRACK
# band_limit: estimator and burst detector take BAND_TAPS at D = 1
# inband_lag: in-band power with the lag-one product at D = 2 and 4 (default
# True)
# gain_average: RSSI through the averaged gain (default True), gain_leak its
# leak (default GAIN_LEAK), band_gain_log the offset of the band limit in
# 1/256 dB (default BAND_GAIN_LOG), gain_restart the average restarting on
# every sample whose in-band power is zero (default True), not only at a clear,
# gain_step the drop in dB beyond which a gain restarts it (default
# GAIN_STEP_DB, None never), gain_step_rise a rise as well (default False)
# burst_band: RSSI from a second in-band average behind BURST_TAPS at the
# decimations of burst_rates (default BURST_RATES), the squelch staying on the
# first (default True), burst_taps its taps (default BURST_TAPS) and
# burst_gain_log its offset in 1/256 dB, a number or a dict by decimation
# (default BURST_GAIN_LOG)
# event_delay: beats from the symbol of a REACQ or TRACK to the sample that
# carries it
# timeout_reacq: a search timeout raises REACQ "always", or only after
# "settle" (a search that saw SETTLE)
# settled_timeout: a search that saw SETTLE ends 2R symbols after its last
# SETTLE symbol and 18 symbols after its last dotting symbol, whichever is later
# slip_detector: "phase" (loop phase against the integrator's prediction),
# "turn" (the averaged squared symbol turns past a half cycle) or "both"
# frame_aborts: a slip or a lost lock aborts the frame (False lets every
# frame run to its end, to score slips against the true phase)
# narrow_taps: narrow band-edge pair (a, b) in place of NARROW, stored newest
# input first (None: NARROW)
# evm_reference: the EVM deviation is taken from the fast reference R, and a
# symbol whose EVM sample exceeds evm_reject times V leaves V and R, with the
# evm_hold symbols after it, and A when hold_amplitude is set (False: from A,
# every symbol kept). A is held only on a held symbol whose abs(Re y) is not
# above R. While TRACK is low the symbol count stops at
# acquisition_count. average_lsb = (A, V, nearest) steps A and V in those
# units, rounded to nearest or down, as the stored averages are (None:
# exact).
OPTIONS = dict(
    estimator="sliding", freq_preset=None, search_from_dots=True, inband_squelch=True,
    timing_preset=True, pll_normalised=True, sync_on_lock=False, fll_wide_rates=(),
    search_from_estimate=True, fll_acq="track", sliding=None, normalised=None,
    fll_scale=1.0, band_limit=True, event_delay=EVENT_DELAY, timeout_reacq="settle",
    slip_detector="both", frame_aborts=True, evm_reference=True,
    settled_timeout=True, narrow_taps=None, fll_track_scale=0.0, timing_wait=True,
    timing_track_idle=True,
)

# the loop gating of the earlier design: timing loop held while the estimator
# is busy, acquisition gains until TRACK, FLL tracking at the acquisition gain
LOOPS_BEFORE = dict(timing_wait=False, timing_track_idle=False, fll_track_scale=1.0)

# the acquisition before the estimator redesign
PREVIOUS = dict(
    estimator="window", inband_squelch=False, timing_preset=False, pll_normalised=False,
    sync_on_lock=True, fll_wide_rates=(1, 2), search_from_estimate=False, fll_acq="acq",
    band_limit=False, timeout_reacq="always", settled_timeout=False, **LOOPS_BEFORE,
)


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
# h(-16) in y(k) = sum h(n) x(k - 16 - n). The narrow lobes end at 0.725 of
# the symbol rate (7.0 kHz at 9.6 kbaud), where a neighbour 12.5 kHz away is
# still in its roll-off. NARROW_GAIN sets the FLL detector's slope.
NARROW_F0 = 0.55
NARROW_W = 0.35
NARROW_GAIN = 0.59
MF = rrc_taps() * 8.0
NARROW = tuple(taps * 4.0 * NARROW_GAIN for taps in band_edge_taps(NARROW_F0, NARROW_W))
WIDE = tuple(taps * 16.0 for taps in band_edge_taps(1.0, 1.5))

# FLL detector slope on random data, 4 Im(A conj B) per frequency word at
# one beat per 4-sps sample (calibrate() fills it in)
SCALE = dict(fll_narrow=None, fll_wide=None)


def cic_weights(decimation):
    box = np.ones(decimation)
    return np.convolve(box, box) / decimation ** 2


def calibrate(pairs=None):
    """FLL detector slopes on a noise-free random-data signal at 64 rms."""
    pairs = pairs or (("fll_narrow", NARROW), ("fll_wide", WIDE))
    slopes_of = {}
    rng = np.random.default_rng(7)
    symbols = rng.choice([-1.0, 1.0], 4000)
    upsampled = np.zeros(len(symbols) * 4)
    upsampled[::4] = symbols
    x = np.convolve(upsampled, rrc_taps())[HALF:HALF + len(upsampled)]
    x *= 64.0 * np.sqrt(2.0) / np.std(x)
    t = np.arange(len(x))
    for name, pair in pairs:
        slopes = []
        for freq in (-64.0, 64.0):
            y = x * np.exp(2j * np.pi * freq * t / 65536.0)
            a = np.convolve(y, pair[0])[TAPS:len(y)]
            b = np.convolve(y, pair[1])[TAPS:len(y)]
            slopes.append(np.mean(4 * np.imag(a * np.conj(b))) / freq)
        slopes_of[name] = float(np.mean(slopes))
    return slopes_of


def bit_errors(a, b):
    return bin(a ^ b).count("1")


# ----------------------------------------------------------------------------
# Demodulator
# ----------------------------------------------------------------------------

class Demodulator:
    def __init__(self, count, rate, gains=None, params=None, options=None):
        if SCALE["fll_narrow"] is None:
            SCALE.update(calibrate())
        self.count = count
        self.rate = rate
        self.decimation = 1 << rate
        self.g = dict(GAINS, **(gains or {}))
        self.p = dict(PARAMS, **(params or {}))
        self.o = dict(OPTIONS, **(options or {}))
        self.s = dict(SLIDING, **(self.o["sliding"] or {}))
        self.n = dict(NORMALISED, **(self.o["normalised"] or {}))
        self.beat = 0
        self.index = 0
        self.weights = cic_weights(self.decimation)
        self.mf_taps = MF
        self.narrow = NARROW if self.o["narrow_taps"] is None else self.o["narrow_taps"]
        self.fll_slope = SCALE["fll_narrow"]
        if self.o["narrow_taps"] is not None:
            self.fll_slope = calibrate((("fll_narrow", self.narrow),))["fll_narrow"]
        zeros = lambda dtype=float: np.zeros(count, dtype=dtype)

        # AGC
        self.power = zeros()
        self.low_count = zeros(int)
        self.low_sum = zeros()
        self.blank_count = zeros(int)
        self.stretch_count = zeros(int)
        self.stretch_sum = zeros()
        self.squelch = zeros(bool)
        self.rssi = np.full(count, -128.0)
        self.track = zeros(bool)
        self.gain = zeros()
        self.inband_power = zeros()
        self.burst_power = zeros()
        self.inband_previous = zeros(complex)
        self.inband_gain = np.full(count, np.nan)

        # derotator, decimator, filters
        self.freq = zeros()
        self.phase = zeros()
        self.corrections = [zeros() for _ in range(3)]
        self.cic_line = np.zeros((count, 2 * self.decimation - 1), dtype=complex)
        self.line = np.zeros((count, TAPS), dtype=complex)

        # carrier estimator
        self.est_state = np.full(count, WAIT)
        self.est_position = zeros(int)
        self.est_sums = np.zeros((count, 6), dtype=complex)
        self.est_count = zeros(int)
        self.est_hold = zeros(int)
        self.est_reference = zeros()
        self.est_settle = zeros(int)
        self.previous_sq = zeros(bool)
        self.settling = zeros(bool)
        self.estimates = [[] for _ in range(count)]
        self.reacq_due = np.full(count, -1)
        self.track_due = np.full(count, -1)
        self.lost_estimates = 0

        # timing
        self.theta = zeros()
        self.tim_integ = zeros()
        self.line_power = zeros()
        self.mf_history = np.zeros((count, 4), dtype=complex)
        self.pending = [np.full(count, -1.0), np.full(count, -1.0)]
        self.pending_settle = zeros(bool)

        # PLL
        self.pll_phase = zeros()
        self.pll_integ = zeros()
        self.amplitude = zeros()
        self.magnitude = zeros()
        self.metric = zeros()
        self.evm = zeros()
        self.reference = zeros()
        self.held = zeros(int)
        self.symbols = zeros(int)
        self.slip_ref = zeros()
        self.in_phase = zeros()
        self.quadrature = zeros()
        self.locked = zeros(bool)
        self.trace = None
        self.snr = zeros()

        self.sync = [FrameSync(self.p, self.o) for _ in range(count)]
        self.frames = [[] for _ in range(count)]
        self.events = [[] for _ in range(count)]
        self.lock_beats = [[] for _ in range(count)]
        self.reacquire(np.ones(count, dtype=bool), clear=True)

    def reacquire(self, mask, clear=False):
        self.lost_estimates += int((mask & ((self.est_state == SOLVE)
                                            | ((self.est_state == SETTLE) & ~clear))).sum())
        self.reacq_due[mask] = -1
        self.track_due[mask] = -1
        self.track[mask] = False
        preset = self.o["freq_preset"]
        landed = self.est_state != WAIT
        self.freq[mask] = 0.0 if preset is None else np.broadcast_to(preset, self.count)[mask]
        self.phase[mask] = 0.0
        for correction in self.corrections:
            correction[mask] = 0.0
        self.theta[mask] = 0.0
        self.tim_integ[mask] = 0.0
        self.pending[0][mask] = -1.0
        self.pending[1][mask] = -1.0
        self.reset_pll(mask)

        # The sliding sums survive a REACQ that finds no estimate given, so a
        # search timeout on the noise ahead of a burst does not restart them.
        restart = mask & (landed | clear) if self.o["estimator"] == "sliding" else mask
        self.est_state[restart] = WAIT
        self.est_position[restart] = 0
        self.est_sums[restart] = 0.0
        self.est_count[restart] = 0
        self.est_hold[restart] = 0
        if clear:
            self.est_reference[mask] = 0.0
        self.est_settle[mask] = 0
        self.settling[mask] = False

    def reset_pll(self, mask):
        for array in (self.pll_phase, self.pll_integ, self.amplitude, self.magnitude, self.metric,
                      self.evm, self.slip_ref, self.in_phase, self.quadrature):
            array[mask] = 0.0
        self.reference[mask] = 0.0
        self.held[mask] = 0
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
        if not self.o["inband_squelch"]:
            rssi = np.where(level > 0, np.round(10 * np.log10(np.maximum(level, 1e-30)
                                                              / (2 * FULL_SCALE ** 2))), -128.0)
            self.rssi = rssi
            self.squelch = np.where(self.squelch, rssi > -p["sq_level"] - 3, rssi >= -p["sq_level"])
        gain = np.minimum(p["agc_target"] / np.sqrt(np.maximum(level, 1e-30) / 2.0), p["gain_max"])
        self.gain = gain

        # impulse blanking; in acquisition mode a beat over the threshold
        # after AGC_STEP_RUN blanked beats in a row is a step
        holding = self.blank_count > 0
        threshold = p["blank_factor"] * np.maximum(level, p["blank_floor"])
        high = power > threshold
        blank = high | holding
        counting = blank & ~self.track
        run = p["agc_step_run"]
        full = self.stretch_count >= run
        step = high & counting & full
        # x at I = Q = -2048 enters the stretch sum as 2^23 - 1, as in the row
        stretch_power = np.minimum(power, 2.0 ** 23 - 1)
        self.stretch_sum = np.where(counting, self.stretch_sum + np.where(full, 0.0, stretch_power),
                                    0.0)
        self.stretch_count = np.where(counting, np.minimum(self.stretch_count + 1, run), 0)
        self.blank_count = np.where(step, 0, np.where(high, p["blank_hold"],
                                                      np.maximum(self.blank_count - 1, 0)))

        # power estimate: step, attack, reload after a run of low beats, decay
        update = ~blank & ~self.track
        low = update & (16 * power < level)
        self.low_count = np.where(low, self.low_count + 1, 0)
        self.low_sum = np.where(low, self.low_sum + power, 0.0)
        reload = low & (self.low_count >= p["agc_drop_run"])
        new = np.where(power > level, level + p["agc_fast"] * (power - level),
                       np.where(reload, self.low_sum / np.maximum(self.low_count, 1),
                                level - p["agc_slow"] * (level - power)))
        new = np.where(step, self.stretch_sum / run, new)
        self.power = np.where(update | step, new, level)
        self.stretch_count[step] = 0
        self.stretch_sum[step] = 0.0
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

    def inband(self, x):
        """Squelch and RSSI from the in-band power, referred to the input."""
        p = self.p
        power = np.abs(x) ** 2
        lag = self.decimation > 1 and self.o.get("inband_lag", True)
        if lag:
            power += LAG_WEIGHT * np.real(x * np.conj(self.inband_previous))
        empty = self.inband_power <= 0
        self.inband_previous = x.copy()
        leak = self.s["squelch_leak"]
        self.inband_power += (power - self.inband_power) * leak
        self.inband_power = np.maximum(self.inband_power, 0.0)
        gain_log = 20 * np.log10(np.maximum(self.gain, 1e-30))
        if self.o.get("gain_average", True):
            restart = np.isnan(self.inband_gain)
            if self.o.get("gain_restart", True):
                restart |= empty
            step = self.o.get("gain_step", GAIN_STEP_DB)
            if step is not None:
                drop = np.nan_to_num(self.inband_gain) - gain_log
                if self.o.get("gain_step_rise", False):
                    drop = np.abs(drop)
                restart |= drop > step
            self.inband_gain = np.where(restart, gain_log, self.inband_gain)
            self.inband_gain += (gain_log - self.inband_gain) * self.o.get("gain_leak", GAIN_LEAK)
            gain_log = self.inband_gain
        scale = 16.0 / 10.0 ** (gain_log / 10.0)
        referred = self.inband_power * scale
        if self.decimation == 1 and self.o["band_limit"]:
            referred /= 10.0 ** (self.o.get("band_gain_log", BAND_GAIN_LOG) / 2560.0)
        if lag:
            referred /= 10.0 ** (LAG_GAIN_LOG / 2560.0)
        squelch_exact = np.where(self.inband_power > 0, 10 * np.log10(
            np.maximum(referred, 1e-30) / (2 * FULL_SCALE ** 2)), -128.0)
        self.rssi_exact = squelch_exact

        # RSSI from the power behind the sharper band limit
        if self.o.get("burst_band", True) and self.decimation in self.o.get("burst_rates",
                                                                            BURST_RATES):
            taps = self.o.get("burst_taps")
            z = self.line @ (BURST_TAPS if taps is None else taps)
            z = np.clip(z.real, -511, 511) + 1j * np.clip(z.imag, -511, 511)
            self.burst_power += (np.abs(z) ** 2 - self.burst_power) * leak
            offset = self.o.get("burst_gain_log")
            offset = BURST_GAIN_LOG if offset is None else offset
            if isinstance(offset, dict):
                offset = offset[self.decimation]
            referred = self.burst_power * scale / 10.0 ** (offset / 2560.0)
            self.rssi_exact = np.where(self.burst_power > 0, 10 * np.log10(
                np.maximum(referred, 1e-30) / (2 * FULL_SCALE ** 2)), -128.0)
        self.rssi = np.round(self.rssi_exact)
        rssi = np.round(squelch_exact)
        self.squelch = np.where(self.squelch, rssi > -p["sq_level"] - 3, rssi >= -p["sq_level"])

    def estimate_window(self, x):
        """Carrier estimate over a squelch-aligned window (section 4.4)."""
        rs = 65536.0 / (4 * self.decimation)
        state = self.est_state
        rising = self.squelch & ~self.previous_sq
        self.previous_sq = self.squelch.copy()
        track = self.track
        state[rising] = WAIT
        start = (state == WAIT) & self.squelch
        state[start] = OPEN
        self.est_position[start] = 0
        self.est_sums[start] = 0.0
        state[track] = IDLE
        position = self.est_position

        # sums over positions 8 to 71
        line = self.line
        y0, y1 = line[:, 0] ** 2, line[:, 1] ** 2
        terms = np.stack([y0 * np.conj(y1), line[:, 0] * np.conj(line[:, 4]),
                          line[:, 0] * np.conj(line[:, 8]), np.abs(line[:, 0]) ** 2 + 0j,
                          np.zeros(self.count), np.zeros(self.count)], axis=1)
        opened = state == OPEN
        check = opened & np.isin(position, (24, 40, 56))
        failed = check & (16 * magnitude(self.est_sums[:, 1]) < 5 * self.est_sums[:, 3].real)
        self.est_sums[failed] = 0.0
        position[failed] = 8
        enter = opened & (position >= 8) & (position <= 71)
        self.est_sums[enter] += terms[enter]

        valid = np.zeros(self.count, dtype=bool)
        estimate = np.zeros(self.count)
        finish = (state == OPEN) & (position == 74)
        if finish.any():
            sums = self.est_sums[finish]
            coherent = 16 * magnitude(sums[:, 1]) >= 7 * sums[:, 3].real
            f1 = rs * np.angle(sums[:, 0]) / np.pi
            g4 = rs * np.angle(-sums[:, 1]) / (2 * np.pi)
            f4 = fold(g4 + rs * np.round((f1 - g4) / rs), rs)
            g8 = rs * np.angle(sums[:, 2]) / (4 * np.pi)
            f = fold(g8 + rs / 2 * np.round(2 * (f4 - g8) / rs), rs)
            index = np.flatnonzero(finish)
            valid[index[coherent]] = True
            estimate[index] = np.where(coherent, f, 0.0)
            state[index[coherent]] = SETTLE
            self.est_settle[index[coherent]] = 24
            self.est_sums[index[~coherent]] = 0.0
            position[index[~coherent]] = 7
        position[state == OPEN] += 1

        settling = (state == SETTLE) & ~valid
        self.est_settle[settling] -= 1
        done = settling & (self.est_settle < 0)
        state[done] = IDLE
        self.settling = (state == SETTLE) & ~valid
        busy = ((state == WAIT) | (state == OPEN) | (state == SETTLE)) & ~valid
        return valid, estimate, busy

    def estimate_sliding(self, x):
        """Carrier estimate from leaky sums judged on every sample."""
        s = self.s
        rs = 65536.0 / (4 * self.decimation)
        state = self.est_state
        state[self.track] = IDLE
        z = self.band
        power = np.abs(z[0]) ** 2
        rotation = (-1j) ** (self.index % 4)
        terms = np.stack([z[0] * np.conj(z[1]), z[0] * np.conj(z[4]),
                          z[0] * np.conj(z[16]), power + 0j, power * rotation,
                          np.zeros(self.count)], axis=1)
        waiting = state == WAIT
        leak = np.array([s["leak_c1"], s["leak"], s["leak"], s["leak"], s["leak"], 0.0])
        self.est_sums[waiting] += (terms[waiting] - self.est_sums[waiting]) * leak
        self.est_count[waiting] = np.minimum(self.est_count[waiting] + 1, 255)

        # Hold after silence and on a rise of the power. The AGC raises the
        # leading tail of a burst far above what the sums held before it, and
        # the tail rings at the band edge.
        power_sum = self.est_sums[:, 3].real
        level = np.where(waiting, power_sum, power)
        self.est_reference += (level - self.est_reference) * s["reference_leak"]
        quiet = waiting & (self.est_count >= s["min_count"]) & (power_sum < s["min_power"])
        self.est_hold[quiet] = s["hold"]
        ticking = waiting & ~quiet & (self.est_hold > 0) & (self.index % 4 == 0)
        self.est_hold[ticking] -= 1
        rising = power_sum > s["rise"] * self.est_reference

        # The angles take three more samples, with the sums held, and the
        # estimate leaves with the third.
        sums = self.est_sums
        c4, c16, t = s["coherence_c4"], s["coherence_c16"], 0.0
        if self.decimation == 1 and self.o["band_limit"]:
            c4 = c16 = s["coherence_band"]
            t = s["coherence_t"]
        coherent = (waiting & (self.est_count >= s["min_count"]) & (self.est_hold == 0) & ~rising
                    & (sums[:, 3].real >= s["min_power"])
                    & (magnitude(sums[:, 1]) >= c4 * sums[:, 3].real)
                    & (magnitude(sums[:, 2]) >= c16 * sums[:, 3].real)
                    & (magnitude(sums[:, 4]) >= t * sums[:, 3].real))
        solving = state == SOLVE
        self.est_position[solving] += 1
        valid = solving & (self.est_position >= 3)
        state[coherent] = SOLVE
        self.est_position[coherent] = 0
        estimate = np.zeros(self.count)
        if valid.any():
            c = sums[valid]
            # C1 reads low behind the CIC, by a factor that depends on the
            # rate. Behind the band limit it is not used, because C4 alone
            # covers +-Rs / 2.
            scale = C1_SCALE[self.decimation]
            if self.decimation == 1 and self.o["band_limit"]:
                scale = 0.0
            f1 = 2 * rs * np.angle(c[:, 0]) / np.pi * scale
            g4 = rs * np.angle(-c[:, 1]) / (2 * np.pi)
            f4 = g4 + rs * np.round((f1 - g4) / rs)
            g16 = rs * np.angle(c[:, 2]) / (8 * np.pi)
            estimate[valid] = g16 + rs / 4 * np.round(4 * (f4 - g16) / rs)
            index = np.flatnonzero(valid)
            state[index] = SETTLE
            self.est_settle[index] = s["settle"][self.decimation]
            if self.o["timing_preset"]:
                # symbol centres where the symbol-rate line of abs(x)^2 peaks
                self.theta[index] = np.mod(self.index / 4.0
                                           + np.angle(c[:, 4]) / (2 * np.pi), 1.0)
                self.tim_integ[index] = 0.0
                self.pending[0][index] = -1.0
                self.pending[1][index] = -1.0

        settling = (state == SETTLE) & ~valid
        self.est_settle[settling] -= 1
        done = settling & (self.est_settle < 0)
        state[done] = IDLE
        self.settling = (state == SETTLE) & ~valid
        busy = ((state == WAIT) | (state == SOLVE) | (state == SETTLE)) & ~valid
        return valid, estimate, busy

    def sample(self, x):
        g = self.g
        due = (self.reacq_due >= 0) & (self.reacq_due <= self.beat - 1)
        if due.any():
            self.reacquire(due)
        tracked = (self.track_due >= 0) & (self.track_due <= self.beat - 1)
        self.track[tracked] = True
        self.track_due[tracked] = -1
        self.line = np.roll(self.line, 1, axis=1)
        self.line[:, 0] = x

        # lagged samples of the estimator, band-limited at D = 1
        if self.decimation == 1 and self.o["band_limit"]:
            self.band = {k: np.clip(self.line[:, k:k + len(BAND_TAPS)] @ BAND_TAPS, -511, 511)
                         for k in (0, 1, 4, 16)}
        else:
            self.band = {k: self.line[:, k] for k in (0, 1, 4, 16)}
        if self.o["inband_squelch"]:
            self.inband(self.band[0])
        mf = self.line @ self.mf_taps
        a_narrow, b_narrow = self.line @ self.narrow[0], self.line @ self.narrow[1]

        # carrier estimate
        if self.o["estimator"] == "window" and self.o["freq_preset"] is None:
            valid, estimate, busy = self.estimate_window(x)
        elif self.o["estimator"] == "sliding" and self.o["freq_preset"] is None:
            valid, estimate, busy = self.estimate_sliding(x)
        else:
            valid = busy = np.zeros(self.count, dtype=bool)
            estimate = np.zeros(self.count)
        for ch in np.flatnonzero(valid):
            self.estimates[ch].append((self.beat - 1, estimate[ch], self.freq[ch]))

        # FLL correction, applied three samples later
        slope = self.decimation
        e_narrow = 4 * np.imag(a_narrow * np.conj(b_narrow)) / (self.fll_slope * slope)
        if self.rate in self.o["fll_wide_rates"]:
            a_wide, b_wide = self.line @ WIDE[0], self.line @ WIDE[1]
            e_acq = 4 * np.imag(a_wide * np.conj(b_wide)) / (SCALE["fll_wide"] * slope)
            gain_acq = g["fll_acq_wide"]
        else:
            e_acq, gain_acq = e_narrow, g["fll_acq_narrow"]
        if self.o["freq_preset"] is None:
            acquiring = gain_acq * e_acq
            if self.o["fll_acq"] == "track":
                acquiring = g["fll_track"] * e_narrow
            elif self.o["fll_acq"] == "hold":
                acquiring = 0.0 * e_narrow
            correction = np.where(self.track, g["fll_track"] * e_narrow, acquiring)
            correction = np.where(busy, 0.0, correction) * self.o["fll_scale"]
            correction = np.where(self.track, correction * self.o["fll_track_scale"], correction)
            self.corrections[-1] = np.where(valid, estimate, correction)

        # timing error from the narrow pair, normalized by its average power
        line = (a_narrow + 1j * b_narrow) * np.conj(a_narrow - 1j * b_narrow)
        power = (np.abs(a_narrow) ** 2 + np.abs(b_narrow) ** 2) / 256.0
        shift = np.maximum(np.floor(np.log2(np.maximum(self.line_power, 1.0))) - 4, 0)
        error = np.imag(line * np.exp(-2j * np.pi * self.theta)) / 2.0 ** shift * 2047 / 4096
        self.line_power += np.where(power > self.line_power, (power - self.line_power) / 4,
                                    (power - self.line_power) / 32)
        tracking = self.track
        if self.o["timing_track_idle"] and self.o["timing_preset"]:
            tracking = self.track | (self.est_state == IDLE)
        kp = np.where(tracking, g["tim_kp_track"], g["tim_kp_acq"])
        ki = np.where(tracking, g["tim_ki_track"], g["tim_ki_acq"])
        integral_error = error
        if self.o["timing_preset"]:
            integral_error = np.where(busy | valid, 0.0, error)
            wait = self.o["timing_wait"]
            if wait == "loop":
                integral_error = np.where(self.settling | valid, 0.0, error)
            error = np.where(self.settling | valid, 0.0, error) if wait else integral_error
        self.tim_integ = np.clip(self.tim_integ + ki * integral_error, -TIMING_INTEG_LIMIT,
                                 TIMING_INTEG_LIMIT)
        previous = self.theta
        self.theta = previous + 0.25 + kp * error + self.tim_integ

        self.mf_history = np.roll(self.mf_history, 1, axis=1)
        self.mf_history[:, 0] = mf

        # The NCO passes the symbol centre between samples n and n + 1. The
        # cubic needs n - 1 to n + 2, so the symbol is formed two samples on.
        ready = self.pending[1] >= 0
        if ready.any():
            self.symbol(np.flatnonzero(ready), self.pending[1][ready], self.pending_settle[ready])
        # A wrap in the previous sample's update strobes on this sample, which
        # decides SETTLE
        self.pending[1] = self.pending[0]
        self.pending_settle = self.settling.copy()
        self.pending[0] = np.full(self.count, -1.0)
        crossed = np.floor(self.theta) > np.floor(previous)
        mu = (np.floor(self.theta) - previous) / np.maximum(self.theta - previous, 1e-9)
        self.pending[0][crossed] = np.clip(mu[crossed], 0.0, 1.0 - 1e-9)
        self.theta = np.mod(self.theta, 1.0)
        self.index += 1

    # ------------------------------------------------------------------------
    # Symbol rate
    # ------------------------------------------------------------------------

    def symbol(self, index, mu, settle):
        g = self.g
        p = self.p
        h = self.mf_history[index]
        xm1, x0, x1, x2 = h[:, 3], h[:, 2], h[:, 1], h[:, 0]
        c1 = -xm1 / 3 - x0 / 2 + x1 - x2 / 6
        c2 = xm1 / 2 - x0 + x1 / 2
        c3 = -xm1 / 6 + x0 / 2 - x1 / 2 + x2 / 6
        y = ((c3 * mu + c2) * mu + c1) * mu + x0
        y = np.where(settle, 0.0, y)
        normalised = self.o["pll_normalised"]
        restart = np.zeros(self.count, dtype=bool)
        if normalised:
            restart[index[settle]] = True
            self.reset_pll(restart)

        # rotation, decision, loop
        track = self.track[index]
        received = y
        phase_before = self.pll_phase[index].copy()
        y = y * np.exp(-1j * self.pll_phase[index])
        decision = np.where(y.real > 0, 1.0, -1.0)
        n = self.symbols[index]
        if normalised:
            nn = self.n
            weight = 2.0 ** -np.minimum(nn["amp_g"], np.floor(np.log2(n + 1)))
            self.magnitude[index] += (magnitude(y) - self.magnitude[index]) * weight
            error = decision * y.imag / np.maximum(self.magnitude[index], 1e-9)
            kp = np.where(track, nn["kp_track"], nn["kp_acq"])
            ki = np.where(track, nn["ki_track"], nn["ki_acq"])
        else:
            error = decision * y.imag / SYMBOL_NOMINAL
            kp = np.where(track, g["pll_kp_track"], g["pll_kp_acq"])
            ki = np.where(track, g["pll_ki_track"], g["pll_ki_acq"])
        limit = p["pll_integ_limit"]
        self.pll_integ[index] = np.clip(self.pll_integ[index] + ki * error, -limit, limit)
        self.pll_phase[index] += kp * error + self.pll_integ[index]

        # The first symbol after a restart sets the start phase to half the
        # angle of its square, in (-pi/2, pi/2], and leaves the averages.
        start = (n == 0) if normalised else np.zeros(len(index), dtype=bool)
        angle = np.angle(y)
        angle = np.where(angle > np.pi / 2, angle - np.pi,
                         np.where(angle <= -np.pi / 2, angle + np.pi, angle))
        self.pll_phase[index] = np.where(start, angle, self.pll_phase[index])
        self.pll_integ[index] = np.where(start, 0.0, self.pll_integ[index])

        # averages, lock and SNR
        count = n if normalised else n + 1
        weight = np.where(start, 0.0, 2.0 ** -np.minimum(8, np.floor(np.log2(np.maximum(count, 1)))))
        amplitude = self.amplitude[index]
        weight_evm = weight
        if self.o["evm_reference"]:
            # The deviation is taken from R, which settles within 8 symbols,
            # because the level at the PLL can step by several percent while
            # A still averages the preamble. A symbol far outside V and the
            # symbol after it update neither V nor R, nor A where abs(Re y)
            # is not above R, so that a blanked impulse cannot hold the
            # average of a frame, while A follows a rise of the level.
            reference = self.reference[index]
            deviation = np.where(weight == 1.0, 0.0, np.abs(y.real) - np.floor(reference))
            sample = deviation ** 2 + y.imag ** 2
            gear = np.floor(np.log2(np.maximum(count, 1)))
            outlier = (gear >= 3) & (sample > p["evm_reject"] * self.evm[index])
            below = np.abs(y.real) <= np.floor(reference)
            held = outlier | (self.held[index] > 0)
            self.held[index] = np.where(outlier, p["evm_hold"], np.maximum(self.held[index] - 1, 0))
            weight_evm = np.where(held, 0.0, weight)
            weight_reference = np.where(held | start, 0.0,
                                        2.0 ** -np.minimum(p["evm_ref_g"], gear))
            self.reference[index] += (np.abs(y.real) - reference) * weight_reference
            if p["hold_amplitude"]:
                weight = np.where(held & below, 0.0, weight)
        else:
            deviation = np.where(weight == 1.0, 0.0, np.abs(y.real) - np.floor(amplitude))
            sample = deviation ** 2 + y.imag ** 2
        step_evm = (sample - self.evm[index]) * weight_evm
        step_amplitude = (np.abs(y.real) - amplitude) * weight
        if p["average_lsb"] is not None:
            amplitude_lsb, evm_lsb, nearest = p["average_lsb"]
            bias = 0.5 if nearest else 0.0
            step_evm = np.floor(step_evm / evm_lsb + bias) * evm_lsb
            step_amplitude = np.floor(step_amplitude / amplitude_lsb + bias) * amplitude_lsb
        self.evm[index] += step_evm
        self.amplitude[index] += step_amplitude
        self.metric[index] += ((np.abs(y.real) - np.abs(y.imag) - self.metric[index])
                               * np.where(start, 0.0, p["lock_alpha"]))

        # (|Re y| - |Im y|, sign(Re y Im y) min(|Re y|, |Im y|)) lies in the
        # quadrant of y^2, so its average turns with twice the phase error
        # and is free of the data.
        quadrature_old = self.quadrature[index].copy()
        in_phase_old = self.in_phase[index].copy()
        folded = np.sign(y.real * y.imag) * np.minimum(np.abs(y.real), np.abs(y.imag))
        weight = np.where(start, 0.0, p["slip_alpha"])
        self.in_phase[index] += (np.abs(y.real) - np.abs(y.imag) - self.in_phase[index]) * weight
        self.quadrature[index] += (folded - self.quadrature[index]) * weight
        # Before sync found the count stops at acquisition_count, so the
        # averages forget the noise ahead of a burst whose preamble brought
        # no restart.
        self.symbols[index] = np.minimum(n + 1, np.where(track, 511, p["acquisition_count"]))
        was = self.locked[index]
        locked = np.where(was, ~(self.metric[index] < p["lock_off"] * self.amplitude[index]),
                          self.metric[index] > p["lock_on"] * self.amplitude[index])
        self.locked[index] = locked
        self.snr[index] = 10 * np.log10(np.maximum(self.amplitude[index], 1e-9) ** 2
                                        / np.maximum(self.evm[index], 1e-9))

        # slip against the phase that the integrator predicts
        predicted = self.slip_ref[index] + self.pll_integ[index]
        offset = np.angle(np.exp(1j * (self.pll_phase[index] - predicted)))
        jumped = track & (np.abs(offset) > np.pi / 2)

        # Slip when the average of the squared symbol, (M, Q), crosses the
        # negative real axis: the averaged phase error passes a quarter turn.
        turned = (track & (self.in_phase[index] < 0) & (in_phase_old < 0)
                  & ((self.quadrature[index] < 0) != (quadrature_old < 0)))
        detector = self.o["slip_detector"]
        slip = (jumped if detector != "turn" else False) | (turned if detector != "phase" else False)
        self.slip_ref[index] = np.where(track & ~slip, predicted + offset / p["slip_window"],
                                        self.pll_phase[index])
        if self.trace is not None:
            self.trace.append((self.beat - 1, index.copy(), received, phase_before, decision,
                               jumped, turned, locked.copy(), track.copy()))

        # a settling symbol leaves the PLL at its reset values
        self.reset_pll(restart)

        beat = self.beat - 1
        for k, ch in enumerate(index):
            if locked[k] and not was[k]:
                self.lock_beats[ch].append(beat)
            event = self.sync[ch].symbol(int(decision[k] > 0), bool(self.squelch[ch]),
                                         bool(locked[k]), bool(slip[k]), beat, bool(settle[k]))
            if event is None:
                continue
            self.events[ch].append((event if isinstance(event, str) else "frame", beat))
            if event == "start":
                if self.o["event_delay"]:
                    self.track_due[ch] = beat + self.o["event_delay"]
                else:
                    self.track[ch] = True
                self.sync[ch].header = dict(freq=self.residual_freq(ch), rssi=int(self.rssi[ch]))
                continue
            if isinstance(event, dict):
                event["snr"] = float(self.snr[ch])
                self.frames[ch].append(event)
            if event == "quiet":
                continue
            if self.o["event_delay"]:
                if self.reacq_due[ch] < 0:
                    self.reacq_due[ch] = beat + self.o["event_delay"]
                continue
            mask = np.zeros(self.count, dtype=bool)
            mask[ch] = True
            self.reacquire(mask)

    def residual_freq(self, ch):
        turns = self.pll_integ[ch] / (2 * np.pi)
        return self.freq[ch] + turns * 9600.0 / self.decimation * 65536.0 / 38400.0


def magnitude(z):
    """Magnitude as max + min / 2 of the absolute components."""
    a, b = np.abs(z.real), np.abs(z.imag)
    return np.maximum(a, b) + np.minimum(a, b) / 2


def fold(f, rs):
    return np.mod(f + rs, 2 * rs) - rs


WAIT, OPEN, SETTLE, IDLE, SOLVE = 0, 1, 2, 3, 4
C1_SCALE = {1: 1.0, 2: 21 / 16, 4: 23 / 16}


# ----------------------------------------------------------------------------
# Frame synchronizer, one channel
# ----------------------------------------------------------------------------

# A search that saw SETTLE waits SETTLED_RUNS times the dotting run length R
# after SETTLE, which lets a decision error fall on any of the first R symbols,
# and SYNC_SLACK symbols after the last dotting symbol, the latest end of a
# sync word behind it (section 8.1).
SETTLED_RUNS = 2
SYNC_SLACK = 18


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

    def symbol(self, bit, squelch, locked, slip, beat, settle=False):
        """Returns None, "start", a frame dict, or the reason of a REACQ."""
        p = self.p
        self.run = self.run + 1 if self.count and bit != (self.history & 1) else 1
        self.count += 1
        self.history = ((self.history << 1) | bit) & 0x7FFFF
        dotting = self.run >= max(p["dot_run"], 4)
        self.dots = ((self.dots << 1) | int(dotting)) & 0x7FFFF

        if self.state == "frame":
            return self.frame_symbol(bit, squelch, locked, slip)

        restart = settle and self.o["search_from_estimate"]
        if self.state == "idle" and (squelch or dotting or restart):
            self.state = "search"
            self.searched = 0
            self.settled = False
        if self.state == "search" and settle:
            self.settled = True
            self.since_settle = 0
        elif self.state == "search" and self.settled:
            self.since_settle += 1
        if self.state != "search":
            return "timeout" if slip else None
        self.searched += 1
        if (dotting and self.o["search_from_dots"]) or restart:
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
        if polarity is not None and squelch and (locked or not self.o["sync_on_lock"]):
            self.state = "frame"
            self.inverted = polarity
            self.bits = []
            self.bad = 0
            self.timestamp = beat
            return "start"
        if self.settled and self.o["settled_timeout"]:
            run = max(p["dot_run"], 4)
            recent_dots = self.dots & ((1 << SYNC_SLACK) - 1)
            expired = self.since_settle >= SETTLED_RUNS * run and not recent_dots
        else:
            expired = self.searched >= p["search_timeout"]
        if slip or expired:
            self.state = "idle"
            self.clear_history()
            if slip or self.settled or self.o["timeout_reacq"] == "always":
                return "timeout"
            return "quiet"
        return None

    def frame_symbol(self, bit, squelch, locked, slip):
        p = self.p
        self.bad = 0 if squelch and locked else self.bad + 1
        if slip and self.o["frame_aborts"]:
            return self.end("slip")
        if self.bad >= p["frame_timeout"] and self.o["frame_aborts"]:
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
