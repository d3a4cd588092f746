#!/usr/bin/env python3
# ============================================================================
# ds_track.py : Mintaka-DS despreading and tracking model
# ============================================================================
"""Despreading and tracking of one Mintaka-DS channel, many bursts at once.

track() takes the AGC-level input of a channel for each burst and the
handoff of the code search, and runs the derotator, the Mintaka-RX matched
filter, the code NCO and cubic Farrow interpolator at half-chip spacing, the
early, prompt and late correlators, the DLL, the pull-in estimate, the FLL,
and the decision PLL and frame synchronizer of Mintaka-RX (imported from
demod.py). All bursts advance together, 4 beats at a time, each from its
own handoff, so every derotator entry takes effect at its own beat.

With fixed=True the tracking unit's own arithmetic follows the integer form
of the algorithm document (despreading and tracking, word lengths), except
that its angles come from a 12-step CORDIC at 2^-24 turn on inputs shifted
into 16 bits, where mtk_freq_cordic works at 2^-20 turn, so low bits differ.
"""

import argparse
import os
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, ".."))
sys.path.insert(0, HERE)
import demod        # noqa: E402

SAMPLE_RATE = 38400.0
SAMPLES_PER_CHIP = 4
CHIPS = 64
SAMPLES_PER_SYMBOL = SAMPLES_PER_CHIP * CHIPS
BAUD = SAMPLE_RATE / SAMPLES_PER_SYMBOL
BIN_HZ = 75.0
WORD_HZ = SAMPLE_RATE / 65536.0          # Hz per derotator word LSB
WORD_PER_BIN = 128                        # 75 Hz in derotator words
BLOCK = 4                                 # beats per model step
BUFFER = 1024                             # matched-filter history per burst

# Schedule of the tracking unit, in beats. The handoff is taken 8 beats
# after the detection and every history entry reaches the derotator 3 beats
# after its own beat. The loops of a symbol run on the beat after the one
# that forms its point k = 127. The FLL entry follows one beat later and the
# pull-in entry four, and the pull-in phase is that of the beat at which its
# entry reaches the derotator.
HANDOFF_DELAY = 8
HISTORY_DELAY = 3
FIRST_CHIP = 39                           # earliest chip 0 after the handoff beat
LOOP_DELAY = 1
FLL_ENTRY = 1
PULL_ENTRY = 4
PULL_CENTRE = 1042.5                      # derotator beats from window centre to loop beat
NEVER = 1 << 40

SEARCH, PULL_IN, TRACK, FRAME = 0, 1, 2, 3

# Tracking constants. Gains are per symbol: DLL in chips per unit of the
# normalised discriminator (proportional) and chips per symbol per unit
# (rate), FLL as the fraction of the half-symbol frequency error removed.
PARAMS = dict(
    dll_kp_pull=2.0 ** -1, dll_ki_pull=2.0 ** -5,
    dll_kp=2.0 ** -3, dll_ki=2.0 ** -8,
    rate_limit=0.008,                     # chips per symbol, 125 ppm
    pull_skip=2, pull_prompts=8, pull_timeout=24,
    fll_gain=2.0 ** -9,
    abandon_factor=1.0, abandon_run=4, floor_leak=2.0 ** -3, arm_leak=2.0 ** -2,
    track_timeout=24,
    prompt_shift=6,
)

# synchronizer and PLL of Mintaka-RX at their reset values; the search
# timeout is the TRACK timeout counted from the last dotting symbol
RX_OPTIONS = dict(event_delay=0, timeout_reacq="always")


# ----------------------------------------------------------------------------
# DLL discriminator slope
# ----------------------------------------------------------------------------

def raised_cosine(tau):
    """Chip pulse after the transmit and matched RRC filters, tau in chips."""
    tau = np.asarray(tau, dtype=float)
    beta = 0.25
    edge = np.abs(np.abs(tau) - 1 / (2 * beta)) < 1e-9
    value = np.sinc(tau) * np.cos(np.pi * beta * tau) / np.where(edge, 1.0, 1 - (2 * beta * tau) ** 2)
    return np.where(edge, np.pi / 4 * np.sinc(1 / (2 * beta)), value)


def discriminator(tau):
    """(E^2 - L^2) / (E^2 + L^2) of a noise-free signal at timing error tau."""
    early = raised_cosine(tau - 0.5) ** 2
    late = raised_cosine(tau + 0.5) ** 2
    return (early - late) / (early + late)


# A positive tau means the samples are late, so the early arm is stronger.
DLL_SLOPE = float((discriminator(0.01) - discriminator(-0.01)) / 0.02)


# ----------------------------------------------------------------------------
# Fixed-point helpers
# ----------------------------------------------------------------------------

# Integer form of the loops: DLL shifts of the Q12 discriminator into the
# code NCO phase (left) and rate (right), the rate limit in 2^-24 half chip
# per beat, and the FLL shift of the half-symbol angle (2^-24 turn) into the
# derotator word (2^-4 header unit)
FIXED_GAINS = dict(phase_pull=10, phase=8, rate_pull=2, rate=5, rate_limit=1048, fll=20)

CORDIC_ANGLES = np.round(2.0 ** 24 * np.arctan(2.0 ** -np.arange(16)) / (2 * np.pi))
RECIPROCAL = np.round(256 / (1 + (np.arange(8) + 0.5) / 8))


def cordic_angle(z, steps=12):
    """Angle of z in turns from integer vectoring CORDIC, 2^-24 turn steps."""
    x = np.round(z.real).astype(np.int64)
    y = np.round(z.imag).astype(np.int64)
    flip = (x < 0) | ((x == 0) & (y < 0))
    x = np.where(flip, -x, x)
    y = np.where(flip, -y, y)
    angle = np.zeros(x.shape, dtype=np.int64)
    for i in range(steps):
        d = np.where(y >= 0, 1, -1)
        x, y = x + d * (y >> i), y - d * (x >> i)
        angle += d * int(CORDIC_ANGLES[i])
    angle = angle + np.where(flip, 1 << 23, 0)
    angle = np.mod(angle + (1 << 23), 1 << 24) - (1 << 23)
    return angle / 2.0 ** 24


def leading_one(value):
    value = np.maximum(np.asarray(value, dtype=np.int64), 1)
    return np.floor(np.log2(value)).astype(np.int64)


def normalise(numerator, denominator):
    """numerator / denominator from the leading one and a 3-bit table, Q12."""
    denominator = np.maximum(np.asarray(denominator, dtype=np.int64), 1)
    q = leading_one(denominator)
    r = np.where(q >= 3, (denominator >> np.maximum(q - 3, 0)) & 7, 0)
    scaled = np.asarray(numerator, dtype=np.int64) * RECIPROCAL[r].astype(np.int64)
    shift = q - 4
    return np.where(shift >= 0, scaled >> np.maximum(shift, 0), scaled << np.maximum(-shift, 0))


def round_shift(value, bits):
    """Arithmetic shift right with rounding, halves up."""
    return (np.asarray(value, dtype=np.int64) + (1 << (bits - 1))) >> bits


def sat(value, bits):
    limit = 2 ** (bits - 1)
    return np.clip(value, -limit, limit - 1)


def scale16(z):
    """z shifted right until both components fit 16 bits, for the CORDIC."""
    big = np.maximum(np.abs(np.round(z.real)), np.abs(np.round(z.imag))).astype(np.int64)
    shift = np.maximum(leading_one(big) - 14, 0)
    return (np.round(z.real).astype(np.int64) >> shift) + 1j * (np.round(z.imag).astype(np.int64) >> shift)


def farrow_fixed(x, mu):
    """Cubic Farrow of the Mintaka-RX interpolator, mu in 2^-12 sample."""
    out = np.empty(mu.shape, dtype=complex)
    v = (mu * 2731) >> 14
    parts = []
    for part in (np.round(x.real).astype(np.int64), np.round(x.imag).astype(np.int64)):
        x0, x1, x2, x3 = part[..., 0], part[..., 1], part[..., 2], part[..., 3]
        d3 = -x0 + 3 * x1 - 3 * x2 + x3
        d2 = 3 * x0 - 6 * x1 + 3 * x2
        d1 = -2 * x0 - 3 * x1 + 6 * x2 - x3
        t2 = d2 + ((d3 * mu) >> 12)
        t1 = d1 + ((t2 * mu) >> 12)
        parts.append(sat(x1 + ((t1 * v + 2048) >> 12), 16))
    out.real, out.imag = parts
    return out


def farrow_float(x, mu):
    x0, x1, x2, x3 = x[..., 0], x[..., 1], x[..., 2], x[..., 3]
    c1 = -x0 / 3 - x1 / 2 + x2 - x3 / 6
    c2 = x0 / 2 - x1 + x2 / 2
    c3 = -x0 / 6 + x1 / 2 - x2 / 2 + x3 / 6
    return ((c3 * mu + c2) * mu + c1) * mu + x1


# ----------------------------------------------------------------------------
# Tracker
# ----------------------------------------------------------------------------

def track(samples, handoff, code, symbols, truth=None, params=None, fixed=False):
    """Track every burst from its handoff for a number of symbols.

    samples   complex array (bursts, beats), AGC-level input of the channel
              (256 rms per component), beat 0 = sample index 0
    handoff   dict of int arrays: "index" (beat of the handoff), "phase"
              (code phase in half chips, 0 to 127: the line sample t = beat
              2t at which a symbol's last chip leaves the matched filter,
              modulo 128) and "bin" (carrier bin, 75 Hz each)
    code      chips of the channel's code, +1 or -1, shape (64,) or
              (bursts, 64)
    symbols   symbols to run after the handoff (the channel stops earlier
              when it returns to SEARCH or a frame ends)
    truth     optional dict of arrays "freq_hz", "chip0" (filter-output
              beat of chip 0 of symbol 0) and "chip_period" (beats), for the
              residual errors
    params    overrides of PARAMS
    fixed     integer arithmetic of the tracking unit

    Returns a dict of per-burst arrays and lists:
      sync        sync word found
      sync_symbol symbols from the handoff to sync found (-1 without)
      frames      frame dicts of the Mintaka-RX synchronizer (or None)
      bits        decisions after sync found, polarity resolved (uint8)
      pull_in     symbols from the handoff to TRACK (-1 when never)
      freq_load   carrier error after the pull-in load, Hz (truth only)
      freq_end    carrier error of derotator and PLL at the end, Hz
      code_error  DLL code error, chips rms over TRACK and FRAME
      code_last   code error at the last tracked symbol, chips
      end_reason  why the channel left: "frame", "abandon",
                  "pull_timeout", "track_timeout", "lost_lock", "slip",
                  "lost", "length" or "running"
      end_symbol  symbols from the handoff to the return to SEARCH
      state_log   per burst list of (symbol, state) transitions
    """
    p = dict(PARAMS, **(params or {}))
    x_all = np.asarray(samples)
    count, length = x_all.shape
    code = np.broadcast_to(np.asarray(code, dtype=float), (count, CHIPS))
    start = np.asarray(handoff["index"], dtype=np.int64)
    phase = np.asarray(handoff["phase"], dtype=np.int64) % 128
    freq_bin = np.asarray(handoff["bin"], dtype=np.int64)
    rows = np.arange(count)

    # Demodulator of Mintaka-RX as PLL and frame synchronizer
    backend = demod.Demodulator(count, 0, params=dict(search_timeout=p["track_timeout"]),
                                options=RX_OPTIONS)

    # derotator at zero until the handoff's entry arrives, then one pending
    # change (beat after the handoff, word step, phase step) at a time
    word = np.zeros(count)
    rotation = np.zeros(count)
    pending_beat = np.full(count, HANDOFF_DELAY + HISTORY_DELAY, dtype=np.int64)
    pending_word = (WORD_PER_BIN * freq_bin).astype(float)
    pending_phase = np.zeros(count)
    line = np.zeros((count, demod.TAPS - 1), dtype=complex)
    history = np.zeros((count, BUFFER), dtype=complex)
    produced = 0                            # filter outputs 1 .. produced exist

    # code NCO: tau = filter output (beats after the handoff) of chip 0 of
    # the next symbol, drift = chip period change in chips per symbol
    end = np.mod(2 * phase - start, SAMPLES_PER_SYMBOL)
    first_chip = HANDOFF_DELAY + FIRST_CHIP
    end = end + SAMPLES_PER_SYMBOL * np.ceil((first_chip + 252 - end) / SAMPLES_PER_SYMBOL)
    tau = end - 252.0
    drift = np.zeros(count)
    half_last = np.full(count, np.nan + 0j)
    closed = np.full(count, -np.inf)        # beat that formed the last point k = 127

    # channel state
    state = np.full(count, PULL_IN)
    processed = np.zeros(count, dtype=int)
    pull_count = np.zeros(count, dtype=int)
    prompts = np.zeros((count, p["pull_prompts"]), dtype=complex)
    arms = np.zeros((count, 3))
    floor = np.zeros(count)
    below = np.zeros(count, dtype=int)
    settle = np.zeros(count, dtype=bool)
    was_locked = np.zeros(count, dtype=bool)

    result = dict(
        sync=np.zeros(count, dtype=bool), sync_symbol=np.full(count, -1),
        frames=[None] * count, bits=[np.zeros(0, dtype=np.uint8) for _ in range(count)],
        pull_in=np.full(count, -1), freq_load=np.full(count, np.nan),
        freq_end=np.full(count, np.nan), code_error=np.full(count, np.nan),
        code_last=np.full(count, np.nan), end_reason=["running"] * count,
        end_symbol=np.full(count, -1), state_log=[[(0, "PULL_IN")] for _ in range(count)],
    )
    squares = np.zeros(count)
    tracked = np.zeros(count, dtype=int)

    def leave(b, reason, symbol):
        state[b] = SEARCH
        result["end_reason"][b] = reason
        result["end_symbol"][b] = symbol
        result["state_log"][b].append((symbol, "SEARCH"))

    def truth_code_error(index, position):
        if truth is None:
            return np.full(len(index), np.nan)
        absolute = position + start[index]
        period = np.asarray(truth["chip_period"])[index] * CHIPS
        offset = absolute - np.asarray(truth["chip0"])[index]
        return (offset - period * np.round(offset / period)) / np.asarray(truth["chip_period"])[index]

    def schedule(index, beat, step_word, step_phase=0.0):
        waiting = pending_beat[index] < NEVER
        assert not waiting.any(), "derotator entry still pending"
        pending_beat[index] = beat
        pending_word[index] = step_word
        pending_phase[index] = step_phase

    def truth_freq(index, hz):
        if truth is None:
            return np.full(len(index), np.nan)
        return hz - np.asarray(truth["freq_hz"])[index]

    def symbol_step(index, period):
        processed[index] += 1
        symbol = processed[index]

        # half-chip samples k = -1 .. 127 from the cubic Farrow
        offsets = np.arange(-1, 2 * CHIPS)
        position = tau[index, None] + offsets[None, :] * period[:, None] / 2.0

        # The DLL step of the previous symbol reaches the NCO after the beat
        # following its k = 127, so k = 0 can be no earlier than that beat.
        position[:, 1] = np.maximum(position[:, 1], closed[index])
        loop_beat = np.floor(position[:, -1]) + 2 + LOOP_DELAY
        closed[index] = loop_beat - LOOP_DELAY
        base = np.floor(position).astype(np.int64)
        mu = position - base
        taps = history[index[:, None, None], (base[:, :, None] + np.arange(-1, 3)) % BUFFER]
        if fixed:
            y = farrow_fixed(taps, np.floor(mu * 4096).astype(np.int64))
        else:
            y = farrow_float(taps, mu)
        previous = half_last[index]
        y[:, 0] = np.where(np.isnan(previous), y[:, 0], previous)
        on = y[:, 1::2]
        half = y[:, 0::2]
        half_last[index] = half[:, CHIPS]

        # correlators
        c = code[index]
        prompt = (c * on).sum(1)
        early = (c * half[:, :CHIPS]).sum(1)
        late = (c * half[:, 1:]).sum(1)
        first = (c[:, :CHIPS // 2] * on[:, :CHIPS // 2]).sum(1)
        second = prompt - first
        energy = (np.abs(on) ** 2).sum(1)
        if fixed:
            power = lambda v: (np.round(v.real).astype(np.int64) >> 6) ** 2 + (np.round(v.imag).astype(np.int64) >> 6) ** 2
            energy = (np.round(on.real).astype(np.int64) >> 5) ** 2 + (np.round(on.imag).astype(np.int64) >> 5) ** 2
            energy = energy.sum(1)
            p_power, e_power, l_power = power(prompt), power(early), power(late)
            floor_unit = 0.25
        else:
            p_power, e_power, l_power = np.abs(prompt) ** 2, np.abs(early) ** 2, np.abs(late) ** 2
            floor_unit = 1.0

        # noise floor by Parseval and the abandon count
        floor[index] = np.where(symbol == 1, energy,
                                floor[index] + (energy - floor[index]) * p["floor_leak"])
        low = p_power < p["abandon_factor"] * floor[index] * floor_unit
        below[index] = np.where(low, below[index] + 1, 0)

        # DLL on early minus late power
        if fixed:
            total = e_power + l_power
            e = normalise((e_power - l_power) >> 1, total >> 1) / 4096.0
        else:
            e = (e_power - l_power) / np.maximum(e_power + l_power, 1e-30)
        timing = e / DLL_SLOPE
        pulling = state[index] == PULL_IN
        centre = tau[index] + 31.5 * period
        if fixed:
            # phase in 2^-24 half chip, rate in 2^-24 half chip per beat
            e_q = np.round(e * 4096).astype(np.int64)
            step = np.where(pulling, e_q << FIXED_GAINS["phase_pull"], e_q << FIXED_GAINS["phase"])
            rate = np.where(pulling, round_shift(e_q, FIXED_GAINS["rate_pull"]),
                            round_shift(e_q, FIXED_GAINS["rate"]))
            limit = FIXED_GAINS["rate_limit"]
            code_rate = np.clip(np.round(-drift[index] * 2.0 ** 17) + rate, -limit, limit)
            drift[index] = -code_rate / 2.0 ** 17
            tau[index] = tau[index] + CHIPS * period - 2.0 * step / 2.0 ** 24
        else:
            kp = np.where(pulling, p["dll_kp_pull"], p["dll_kp"])
            ki = np.where(pulling, p["dll_ki_pull"], p["dll_ki"])
            drift[index] = np.clip(drift[index] - ki * timing, -p["rate_limit"], p["rate_limit"])
            tau[index] = tau[index] + CHIPS * period - SAMPLES_PER_CHIP * kp * timing

        powers = np.stack([e_power, p_power, l_power], axis=1).astype(float)
        arms[index] = np.where((symbol == 1)[:, None], powers,
                               arms[index] + (powers - arms[index]) * p["arm_leak"])

        # pull-in
        pull = index[pulling]
        if len(pull):
            pull_count[pull] += 1
            use = pull_count[pull] > p["pull_skip"]
            store = pull[use]
            kept = prompt[pulling][use]
            if fixed:
                kept = sat(np.floor(kept.real / 64), 16) + 1j * sat(np.floor(kept.imag / 64), 16)
            prompts[store, (pull_count[store] - 1) % p["pull_prompts"]] = kept
            sums = arms[pull]
            settled = (sums[:, 1] >= sums[:, 0]) & (sums[:, 1] >= sums[:, 2])
            full = pull_count[pull] >= p["pull_skip"] + p["pull_prompts"]
            abandon = below[pull] >= p["abandon_run"]
            for b in pull[abandon]:
                leave(b, "abandon", processed[b])
            done = pull[full & settled & ~abandon]
            if len(done):
                chosen = full & settled & ~abandon
                load(done, centre[pulling][chosen], loop_beat[pulling][chosen])
            late_rows = pull[~abandon & ~(full & settled) & (pull_count[pull] >= p["pull_timeout"])]
            for b in late_rows:
                leave(b, "pull_timeout", processed[b])

        # FLL and tracking errors
        following = index[~pulling]
        if not len(following):
            return
        keep = ~pulling
        cross = second[keep] * np.conj(first[keep])
        if fixed:
            angle = np.round(cordic_angle(scale16(cross)) * 2.0 ** 24).astype(np.int64)
            correction = round_shift(angle, FIXED_GAINS["fll"]) / 16.0
        else:
            turns = np.angle(cross) / (2 * np.pi)
            correction = p["fll_gain"] * turns * 2 * BAUD / WORD_HZ
        schedule(following, loop_beat[keep] + FLL_ENTRY + HISTORY_DELAY, correction)
        error = truth_code_error(following, tau[following] - CHIPS * period[keep])
        squares[following] += np.nan_to_num(error) ** 2
        tracked[following] += 1
        result["code_last"][following] = error

        # abandon and lost lock ahead of the PLL in TRACK. The lock seen is
        # that of the previous symbol's PLL result.
        in_track = state[following] == TRACK
        for b in following[in_track & (below[following] >= p["abandon_run"])]:
            leave(b, "abandon", processed[b])
        for b in following[in_track & (state[following] == TRACK)]:
            if was_locked[b] and not backend.locked[b]:
                leave(b, "lost_lock", processed[b])
            was_locked[b] = backend.locked[b]
        skip = settle[following]
        settle[following] = False
        feed = following[(state[following] != SEARCH) & ~skip]
        if not len(feed):
            return

        # decision PLL and frame synchronizer of Mintaka-RX
        scaled = prompt[keep][np.isin(following, feed)] / 2.0 ** p["prompt_shift"]
        backend.mf_history[feed, 2] = scaled
        backend.squelch[feed] = True
        lengths = [len(backend.events[b]) for b in feed]
        backend.symbol(feed, np.zeros(len(feed)), np.zeros(len(feed), dtype=bool))
        for b, before in zip(feed, lengths):
            events = [event for event, _ in backend.events[b][before:]]
            if state[b] == TRACK:
                if "start" in events:
                    state[b] = FRAME
                    result["sync"][b] = True
                    result["sync_symbol"][b] = processed[b]
                    result["state_log"][b].append((processed[b], "FRAME"))
                elif "timeout" in events or "quiet" in events:
                    leave(b, "track_timeout", processed[b])
            elif state[b] == FRAME:
                for event in events:
                    if event == "frame":
                        result["frames"][b] = backend.frames[b][-1]
                        result["bits"][b] = np.array(backend.sync[b].bits, dtype=np.uint8)
                        leave(b, "frame", processed[b])
                    elif event in ("slip", "lost", "length", "timeout"):
                        result["bits"][b] = np.array(backend.sync[b].bits, dtype=np.uint8)
                        leave(b, "slip" if event == "timeout" else event, processed[b])

    def load(done, centre, loop):
        """Frequency and phase from the last prompts into the derotator."""
        order = (pull_count[done, None] - p["pull_prompts"] + np.arange(p["pull_prompts"])) % p["pull_prompts"]
        z = prompts[done[:, None], order] * (-1.0) ** np.arange(p["pull_prompts"])
        r1 = (z[:, 1:] * np.conj(z[:, :-1])).sum(1)
        r4 = (z[:, 4:] * np.conj(z[:, :4])).sum(1)
        if fixed:
            a1 = cordic_angle(scale16(r1))
            a4 = cordic_angle(scale16(r4))
        else:
            a1 = np.angle(r1) / (2 * np.pi)
            a4 = np.angle(r4) / (2 * np.pi)
        turns = (a4 + np.round(4 * a1 - a4)) / 4.0
        middle = (p["pull_prompts"] - 1) / 2.0
        spin = np.exp(-2j * np.pi * turns[:, None] * (np.arange(p["pull_prompts"]) - middle))
        if fixed:
            spin = np.round(2047 * spin) / 2048
            theta = cordic_angle(scale16((z * spin).sum(1)))
        else:
            theta = np.angle((z * spin).sum(1)) / (2 * np.pi)
        load_beat = loop + PULL_ENTRY + HISTORY_DELAY
        if fixed:
            span = PULL_CENTRE + PULL_ENTRY + HISTORY_DELAY
        else:
            span = load_beat - (centre - middle * SAMPLES_PER_SYMBOL - demod.HALF)
        theta = theta + turns * span / SAMPLES_PER_SYMBOL
        delta = SAMPLES_PER_SYMBOL * turns
        if fixed:
            delta = np.round(delta * 16) / 16
            theta = np.floor(theta * 1024) / 1024
        schedule(done, load_beat, delta, np.mod(theta * 65536.0, 65536.0))
        result["freq_load"][done] = truth_freq(done, (word[done] + delta) * WORD_HZ)
        result["pull_in"][done] = processed[done]
        mask = np.zeros(count, dtype=bool)
        mask[done] = True
        backend.reacquire(mask)
        for b in done:
            backend.sync[b].state = "idle"
            backend.sync[b].clear_history()
            state[b] = TRACK
            settle[b] = True
            was_locked[b] = False
            below[b] = 0
            result["state_log"][b].append((processed[b], "TRACK"))

    reversed_taps = np.ascontiguousarray(demod.MF[::-1])
    total_beats = int(symbols * SAMPLES_PER_SYMBOL + end.max() + 2 * SAMPLES_PER_SYMBOL)
    for block_start in range(1, total_beats, BLOCK):
        active = state != SEARCH
        if not active.any():
            break

        # derotator
        relative = block_start + np.arange(BLOCK)
        beats = start[:, None] + relative[None, :]
        inside = beats < length
        x = np.where(inside, x_all[rows[:, None], np.minimum(beats, length - 1)], 0.0)
        arrived = relative[None, :] >= pending_beat[:, None]
        steps = word[:, None] + np.where(arrived, pending_word[:, None], 0.0)
        angle = (rotation[:, None] + np.cumsum(steps, axis=1) - steps
                 + np.where(arrived, pending_phase[:, None], 0.0))
        if fixed:
            angle = np.floor(angle * 16) / 16
            table = np.floor(np.mod(angle, 65536.0) / 64.0) + 0.5
            y = x * np.round(2047 * np.exp(-2j * np.pi * table / 1024.0)) / 2048.0
            y = np.round(y.real) + 1j * np.round(y.imag)
        else:
            y = x * np.exp(-2j * np.pi * angle / 65536.0)
        applied = arrived[:, -1]
        rotation = np.mod(rotation + steps.sum(1) + np.where(applied, pending_phase, 0.0), 65536.0)
        word = steps[:, -1]
        pending_beat[applied] = NEVER
        pending_word[applied] = 0.0
        pending_phase[applied] = 0.0

        # matched filter at 4 samples per chip
        y = np.clip(y.real / 4.0, -511, 511) + 1j * np.clip(y.imag / 4.0, -511, 511)
        if fixed:
            y = np.floor(y.real) + 1j * np.floor(y.imag)
        z = np.concatenate([line, y], axis=1)
        mf = np.lib.stride_tricks.sliding_window_view(z, demod.TAPS, axis=1) @ reversed_taps
        if fixed:
            mf = sat(np.round(mf.real), 16) + 1j * sat(np.round(mf.imag), 16)
        line = z[:, BLOCK:]
        positions = (block_start + np.arange(BLOCK)) % BUFFER
        history[:, positions] = mf
        produced = block_start + BLOCK - 1

        # symbols whose last late sample and interpolator taps are ready
        while True:
            period = SAMPLES_PER_CHIP * (1.0 + drift / CHIPS)
            ready = active & (state != SEARCH) & (np.floor(tau + 63.5 * period) + 2 <= produced)
            if not ready.any():
                break
            index = np.flatnonzero(ready)
            symbol_step(index, period[index])


    # end of run
    for b in range(count):
        if result["end_reason"][b] == "running":
            result["end_symbol"][b] = processed[b]
    hz = (word + pending_word) * WORD_HZ + backend.pll_integ / (2 * np.pi) * BAUD
    result["freq_end"] = truth_freq(rows, hz)
    result["code_error"] = np.where(tracked > 0, np.sqrt(squares / np.maximum(tracked, 1)), np.nan)
    return result


# ----------------------------------------------------------------------------
# Bursts and handoffs for the figures
# ----------------------------------------------------------------------------

def make_batch(seed, count, ebn0_db, freq_hz=None, ppm=None, payload=16, noise_only=False,
               phase_slip=0.0, bin_spread=20.0, symbols=None, handoff_symbols=(2, 16)):
    """AGC-level inputs, handoffs and truth of a batch of bursts.

    freq_hz and ppm None draw each burst uniformly over the specification's
    range. The handoff lands handoff_symbols (first, last) into the preamble,
    by default 2 to 16 symbols, on the line
    sample nearest the end of a symbol (or one half chip off with
    probability phase_slip), with the bin nearest the offset plus a uniform
    error of up to bin_spread Hz.
    """
    import ds_channel
    rng = np.random.default_rng(seed)
    words = ds_channel.codes()
    inputs, handoff, truth, codes = [], dict(index=[], phase=[], bin=[]), [], []
    for _ in range(count):
        word = words[rng.integers(len(words))]
        freq = rng.uniform(-2400, 2400) if freq_hz is None else freq_hz * rng.choice([-1, 1])
        clock = rng.uniform(-100, 100) if ppm is None else ppm * rng.choice([-1, 1])
        lead = rng.uniform(0.5, 1.5)
        x, burst = ds_channel.burst_input(rng, word, ebn0_db, freq, clock, lead_symbols=lead,
                                          length=payload, symbols=1 if noise_only else symbols)
        if noise_only:
            beats = int(lead * SAMPLES_PER_SYMBOL + (len(burst.bits) + 2) * SAMPLES_PER_SYMBOL)
            x = ds_channel.synthesize(beats, [], rng)[0]
        chip = SAMPLES_PER_CHIP / (1 + clock * 1e-6)
        chip0 = burst.start + ds_channel.FILTER_DELAY
        at = int(rng.integers(handoff_symbols[0], handoff_symbols[1] + 1))
        last = chip0 + (CHIPS * at + CHIPS - 1) * chip
        t = int(np.round(last / 2)) + (rng.choice([-1, 1]) if rng.uniform() < phase_slip else 0)
        handoff["index"].append(2 * t + 2)
        handoff["phase"].append(t % 128)
        handoff["bin"].append(int(np.round((freq + rng.uniform(-bin_spread, bin_spread)) / BIN_HZ)))
        inputs.append(x * 256.0 / np.sqrt(np.mean(np.abs(x) ** 2) / 2))
        truth.append((freq, chip0, chip, burst.bits, at))
        codes.append(ds_channel.code_chips(word))
    width = max(len(x) for x in inputs)
    samples = np.zeros((count, width), dtype=complex)
    for row, x in enumerate(inputs):
        samples[row, :len(x)] = x
    handoff = {key: np.array(value) for key, value in handoff.items()}
    info = dict(freq_hz=np.array([t[0] for t in truth]), chip0=np.array([t[1] for t in truth]),
                chip_period=np.array([t[2] for t in truth]), bits=[t[3] for t in truth],
                handoff_symbol=np.array([t[4] for t in truth]))
    return samples, handoff, np.array(codes), info


def run_batch(job):
    """One batch of a figure point; returns per-burst summaries.

    fixed may be a tuple of both forms, which then run on the same bursts
    and give one summary each.
    """
    seed, count, ebn0_db, kwargs, fixed, params = job
    symbols = kwargs.pop("run_symbols", None)
    samples, handoff, codes, info = make_batch(seed, count, ebn0_db, **kwargs)
    if symbols is None:
        symbols = max(len(b) for b in info["bits"]) + 4
    if isinstance(fixed, tuple):
        return [summarise(track(samples, handoff, codes, symbols, truth=info, params=params,
                                fixed=form), info) for form in fixed]
    return summarise(track(samples, handoff, codes, symbols, truth=info, params=params,
                           fixed=fixed), info)


def summarise(out, info):
    count = len(out["sync"])
    errors, compared = np.zeros(count, dtype=int), np.zeros(count, dtype=int)
    for b in range(count):
        sent = info["bits"][b][ds_preamble_end():]
        got = out["bits"][b]
        n = min(len(sent), len(got))
        if out["sync"][b] and n:
            errors[b] = int((sent[:n] != got[:n]).sum())
            compared[b] = n
    keep = ("sync", "sync_symbol", "pull_in", "freq_load", "freq_end", "code_error", "code_last",
            "end_symbol")
    summary = {key: np.asarray(out[key]) for key in keep}
    summary["end_reason"] = np.array(out["end_reason"])
    summary["errors"] = errors
    summary["compared"] = compared
    summary["handoff_symbol"] = info["handoff_symbol"]
    summary["frame_ok"] = np.array([f is not None and not f["crc_err"] for f in out["frames"]])
    return summary


def ds_preamble_end():
    import ds_channel
    return ds_channel.SYNC_END_SYMBOL + 1


WORKERS = min(8, os.cpu_count() or 1)


def run_point(seed, bursts, ebn0_db, fixed=False, params=None, batch=None, workers=None, **kwargs):
    workers = workers or WORKERS
    batch = batch or min(125, -(-bursts // workers))
    jobs = [(seed * 1000 + k, min(batch, bursts - k * batch), ebn0_db, dict(kwargs), fixed, params)
            for k in range((bursts + batch - 1) // batch)]
    with ProcessPoolExecutor(workers) as pool:
        parts = list(pool.map(run_batch, jobs))
    if isinstance(fixed, tuple):
        return [{key: np.concatenate([part[form][key] for part in parts]) for key in parts[0][form]}
                for form in range(len(fixed))]
    return {key: np.concatenate([part[key] for part in parts]) for key in parts[0]}


# ----------------------------------------------------------------------------
# Decision PLL at 150 baud
# ----------------------------------------------------------------------------

def pll_hold(freqs_hz, ebn0_db=10.0, trials=20, acquire=40, symbols=600, seed=3):
    """Fraction of trials held by the Mintaka-RX PLL per frequency offset.

    Each trial starts the loop from its reset state on random data with a
    random phase and the offset, runs the acquisition gains for acquire
    symbols and the tracking gains after them. A trial is held when it
    ends locked without a slip.
    """
    rng = np.random.default_rng(seed)
    freqs = np.repeat(np.asarray(freqs_hz, dtype=float), trials)
    count = len(freqs)
    backend = demod.Demodulator(count, 0, params=dict(search_timeout=10 ** 9), options=RX_OPTIONS)
    rows = np.arange(count)
    amplitude = 4096.0
    sigma = amplitude / np.sqrt(2 * 10 ** (ebn0_db / 10))
    start = rng.uniform(0, 2 * np.pi, count)
    slipped = np.zeros(count, dtype=bool)
    for m in range(symbols):
        data = rng.choice([-1.0, 1.0], count)
        noise = sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        backend.mf_history[:, 2] = data * amplitude * np.exp(1j * (start + 2 * np.pi * freqs * m / BAUD)) + noise
        backend.squelch[:] = False
        backend.track[:] = m >= acquire
        lengths = [len(events) for events in backend.events]
        backend.symbol(rows, np.zeros(count), np.zeros(count, dtype=bool))
        slipped |= np.array([len(events) > before for events, before in zip(backend.events, lengths)])
    held = ~slipped & backend.locked
    return held.reshape(-1, trials).mean(1)


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------

def theory_ber(ebn0_db):
    from scipy.stats import norm
    return float(norm.sf(np.sqrt(2 * 10 ** (ebn0_db / 10))))


def implied_ebn0(ber):
    """Eb/N0 in dB at which coherent BPSK has this bit error rate."""
    from scipy.stats import norm
    return float(10 * np.log10(norm.isf(ber) ** 2 / 2))


def pulse_loss(code_rms):
    """Mean prompt power loss in dB of a normal code error, rms in chips."""
    nodes, weights = np.polynomial.hermite_e.hermegauss(40)
    gain = (weights * raised_cosine(code_rms * nodes) ** 2).sum() / weights.sum()
    return float(-10 * np.log10(gain))


def farrow_loss():
    """Worst prompt power loss in dB of the cubic at the chip peak."""
    mu = np.linspace(0.0, 1.0, 257)
    taps = raised_cosine((np.arange(-1, 3)[None, :] - mu[:, None]) / SAMPLES_PER_CHIP)
    peak = farrow_float(taps, mu)
    return float(-20 * np.log10(np.min(peak)))


def carrier_loss(freq_rms):
    """Prompt power loss in dB of a carrier error over one symbol."""
    return float(-20 * np.log10(np.sinc(freq_rms / BAUD)))


def ber_of(point):
    return point["errors"].sum() / max(point["compared"].sum(), 1)


class Rows(list):
    """Figure rows, printed as they are added when echo is set."""

    def __init__(self, echo):
        super().__init__()
        self.echo = echo

    def append(self, row):
        super().append(row)
        if self.echo:
            print("%-58s %-34s %s" % row, flush=True)


GROUPS = ("ber", "extremes", "tracking", "deadline", "noise", "pll")


def figures(quick=False, echo=False, groups=GROUPS, ebn0_points=(4, 5, 6, 7, 8)):
    """Tracking figures as rows of (name, value, target)."""
    bursts = 100 if quick else 1000
    rows = Rows(echo)
    if "ber" in groups:
        ber_figures(bursts, rows, ebn0_points)
    if "extremes" in groups:
        extreme_figures(bursts, rows)
    if "tracking" in groups:
        tracking_figures(bursts, rows)
    if "deadline" in groups:
        deadline_figures(rows)
    if "noise" in groups:
        noise_figures(bursts, rows)
    if "pll" in groups:
        pll_figures(quick, rows)
    return rows


def ber_figures(bursts, rows, ebn0_points=(4, 5, 6, 7, 8)):
    """Bit error rate over the full offset range."""
    for ebn0 in ebn0_points:
        if ebn0 == 6:
            point, fixed_point = run_point(40 + ebn0, bursts, 6.0, fixed=(False, True))
        else:
            point = run_point(40 + ebn0, bursts, float(ebn0))
        ber = ber_of(point)
        rows.append(("BER at %d dB, %d bits" % (ebn0, point["compared"].sum()),
                     "%.2e (%.2f dB from theory)" % (ber, ebn0 - implied_ebn0(ber)),
                     "<= %.2e (Q at %d dB, 1 dB)" % (theory_ber(ebn0 - 1), ebn0 - 1)))
        if ebn0 == 6:
            loss = implied_ebn0(ber) - implied_ebn0(ber_of(fixed_point))
            rows.append(("Integer form at 6 dB, same bursts, BER",
                         "%.2e (%.2f dB below float)" % (ber_of(fixed_point), loss), "<= 0.1 dB"))
            code_rms = np.sqrt(np.nanmean(point["code_error"] ** 2))
            freq_rms = np.sqrt(np.nanmean(point["freq_end"][point["sync"]] ** 2))
            rows.append(("Loss at 6 dB, DLL code error %.3f chip rms" % code_rms,
                         "%.3f dB" % pulse_loss(code_rms), "budget"))
            rows.append(("Loss at 6 dB, carrier %.2f Hz rms at frame end" % freq_rms,
                         "%.4f dB" % carrier_loss(freq_rms), "budget"))
            rows.append(("Loss, Farrow at the chip peak, worst", "%.3f dB" % farrow_loss(),
                         "budget"))


def extreme_figures(bursts, rows):
    """Bit error rate at +-2.4 kHz and +-100 ppm."""
    point = run_point(50, bursts, 7.0, freq_hz=2400.0, ppm=100.0, payload=64)
    ber = ber_of(point)
    rows.append(("BER at 7 dB, +-2.4 kHz, +-100 ppm, %d bits" % point["compared"].sum(),
                 "%.2e (%.2f dB from theory)" % (ber, 7 - implied_ebn0(ber)),
                 "<= %.2e" % theory_ber(6.0)))
    rows.append(("Frames found at 7 dB, extremes", "%.3f" % point["sync"].mean(), "report"))
    rows.append(("DLL code error at 7 dB, extremes, rms / p99 of last",
                 "%.3f / %.3f chip" % (np.sqrt(np.nanmean(point["code_error"] ** 2)),
                                       np.nanpercentile(np.abs(point["code_last"]), 99)),
                 "report"))



def tracking_figures(bursts, rows):
    """Pull-in, residual carrier and code error at 10 dB."""
    point = run_point(60, bursts, 10.0, phase_slip=0.1)
    pull = point["pull_in"][point["pull_in"] >= 0]
    rows.append(("Frames found at 10 dB after handoff", "%.4f" % point["sync"].mean(), ">= 0.99"))
    rows.append(("Pull-in at 10 dB, median / p99 / max",
                 "%d / %d / %d symbols" % (np.median(pull), np.percentile(pull, 99), pull.max()),
                 "report"))
    load = point["freq_load"][~np.isnan(point["freq_load"])]
    rows.append(("Carrier after pull-in at 10 dB, rms / p99",
                 "%.2f / %.2f Hz" % (np.sqrt(np.mean(load ** 2)), np.percentile(np.abs(load), 99)),
                 "report"))
    last = np.abs(point["code_last"][point["sync"]])
    rows.append(("DLL code error at 10 dB, rms / p99 of last",
                 "%.3f / %.3f chip" % (np.sqrt(np.nanmean(point["code_error"] ** 2)),
                                       np.nanpercentile(last, 99)), "report"))



def deadline_figures(rows, symbols=(42, 43, 44, 45, 46), bursts=40):
    """Frames found at 10 dB when the handoff follows a late preamble symbol."""
    found = [run_point(at, bursts, 10.0, handoff_symbols=(at, at))["sync"].mean() for at in symbols]
    rows.append(("Frames found, handoff after preamble symbol %s" % ", ".join(map(str, symbols)),
                 " / ".join("%.2f" % value for value in found), "report"))


def noise_figures(bursts, rows):
    """Handoffs of noise alone."""
    point = run_point(70, bursts, 10.0, noise_only=True, run_symbols=160)
    reasons = point["end_reason"]
    rows.append(("False frame starts, noise handoffs", "%d of %d" % (point["sync"].sum(), len(reasons)),
                 "0"))
    rows.append(("Noise handoffs abandoned by the rule", "%.3f" % np.mean(reasons == "abandon"),
                 "report"))
    blind = point["end_symbol"]
    rows.append(("Noise handoff back in SEARCH, median / p99 / max",
                 "%d / %d / %d symbols" % (np.median(blind), np.percentile(blind, 99), blind.max()),
                 "report"))



def pll_figures(quick, rows):
    """Hold range of the decision PLL at 150 baud."""
    freqs = np.arange(0.0, 21.0, 1.0)
    held = pll_hold(freqs, 10.0, trials=10 if quick else 50)
    rows.append(("PLL hold at 10 dB, all trials held up to",
                 "%.0f Hz" % freqs[np.argmin(held >= 1.0) - 1] if (held < 1).any() else ">= 20 Hz",
                 "report"))


def main():
    global WORKERS
    parser = argparse.ArgumentParser()
    parser.add_argument("--figures", action="store_true", help="print the tracking figures")
    parser.add_argument("--quick", action="store_true", help="100 bursts per point")
    parser.add_argument("--only", nargs="+", choices=GROUPS, default=GROUPS,
                        help="figure groups to run")
    parser.add_argument("--ebn0", nargs="+", type=int, default=[4, 5, 6, 7, 8],
                        help="Eb/N0 points of the full-range error rate, dB")
    parser.add_argument("--workers", type=int, default=WORKERS, help="processes")
    args = parser.parse_args()
    WORKERS = args.workers
    if args.figures:
        figures(args.quick, echo=True, groups=args.only, ebn0_points=args.ebn0)


if __name__ == "__main__":
    main()
