#!/usr/bin/env python3
# ============================================================================
# ds_track_ref.py : integer model of the DS tracking unit, beat by beat
# ============================================================================
"""Beat-by-beat integer model of mtk_ds_track: handoff store and pending
flags, code NCO, cubic Farrow, early, prompt and late sums, DLL, floor and
abandon rule, pull-in estimate over the beats after the pull-in, FLL,
states, events, results and the FLL history rows.

Every value is an int. Beats, handoffs and lock reports are applied in the
order of their clock cycles, as the unit sees them."""

SEARCH, PULL_IN, TRACK, FRAME = 0, 1, 2, 3

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------
HANDOFF_DELAY = 8
BIN_STEP = 2048
FIRST_CHIP = 39
LAST_POINT = 127
WRAP = 1 << 24
STEP_NOMINAL = 1 << 23
NCO_MOD = 1 << 26
LAG_ONE = 4096
V_SHIFT = 6
ENERGY_SHIFT = 5
FLOOR_LEAK = 3
ARM_LEAK = 2
ABANDON_RUN = 4
PULL_SKIP = 2
PULL_FULL = 10
PULL_TIMEOUT = 24
PHASE_GAIN_PULL, PHASE_GAIN = 10, 8
RATE_GAIN_PULL, RATE_GAIN = 2, 5
RATE_LIMIT = 1048
FLL_SHIFT = 16
FLL_STEPS = 12
RECIPROCAL = (241, 216, 195, 178, 164, 152, 141, 132)
ARCTAN = (131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41,
          20, 10, 5)
CROSS_W = 36
ENTRY_SHIFT = 10
LOAD_NUM, LOAD_SHIFT = 2099, 11
EST_LAST = 7


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat(value, bits):
    high = (1 << (bits - 1)) - 1
    return max(-high - 1, min(high, value))


def sine_table(k):
    import math
    return int(math.floor(2047 * math.sin(2 * math.pi * (k + 0.5) / 1024) + 0.5))


SINE = [sine_table(k) for k in range(256)]


def sin_cos(index):
    """12-bit sine and cosine of index / 1024 turn from the quarter table."""
    def one(phase):
        phase &= 1023
        addr = (255 - (phase & 255)) if phase & 256 else (phase & 255)
        value = SINE[addr]
        return -value if phase & 512 else value
    return one(index), one(index + 256)


# ----------------------------------------------------------------------------
# Arithmetic blocks of Mintaka-RX
# ----------------------------------------------------------------------------
def farrow(x, lag):
    """mtk_farrow: x = (x0, x1, x2, x3) of one component, lag in 2^-12."""
    mu = 0 if lag >= 4096 else 4096 - lag
    x0, x1, x2, x3 = x
    d3 = -x0 + 3 * x1 - 3 * x2 + x3
    d2 = 3 * x0 - 6 * x1 + 3 * x2
    d1 = -2 * x0 - 3 * x1 + 6 * x2 - x3
    sixth = (mu * 2731) >> 14
    t2 = d2 + ((d3 * mu) >> 12)
    t1 = d1 + ((t2 * mu) >> 12)
    return sat((x1 * 4096 + 2048 + t1 * sixth) >> 12, 16)


def cordic_start(re, im, z_w):
    """Leading sign, shift to 16 bits and quarter turn of mtk_freq_cordic."""
    lead = 0
    for k in range(z_w - 1):
        if ((re >> k) & 1) != ((re >> (z_w - 1)) & 1) or ((im >> k) & 1) != ((im >> (z_w - 1)) & 1):
            lead = k
    shift = (z_w - 2) - lead
    norm_re = wrap((re << shift) >> (z_w - 16), 16)
    norm_im = wrap((im << shift) >> (z_w - 16), 16)
    if norm_re < 0:
        if norm_im >= 0:
            return norm_im, -norm_re, 1 << 18
        return -norm_im, norm_re, wrap(-(1 << 18), 20)
    return norm_re, norm_im, 0


def cordic_steps(state, first, count):
    x, y, angle = state
    for i in range(first, first + count):
        down = y >= 0
        xs, ys = x >> i, y >> i
        if down:
            x, y, angle = x + ys, y - xs, angle + ARCTAN[i]
        else:
            x, y, angle = x - ys, y + xs, angle - ARCTAN[i]
        x, y, angle = wrap(x, 18), wrap(y, 18), wrap(angle, 20)
    return x, y, angle


def cordic_angle(re, im, steps):
    return cordic_steps(cordic_start(re, im, CROSS_W), 0, steps)[2]


def leading_one(value):
    return value.bit_length() - 1


# ----------------------------------------------------------------------------
# Channel rows
# ----------------------------------------------------------------------------
def reset_track():
    return dict(state=SEARCH, gone=0, open=0, close=0, fresh=0, settle=0, was_lock=0, clip=0,
                count=0, frac=0, rate=0, pull=0, below=0, phase=0, prev0=0, prev1=0, fll=0,
                fll_entry=0,
                floor=0, arms=[0, 0, 0], theta=0, ring=[(0, 0)] * 8, est=0,
                r1=(0, 0), r4=(0, 0), a1=0, t4=0, spin=(0, 0))


def reset_corr():
    return dict(hist=[(0, 0)] * 3, prompt=(0, 0), first=(0, 0), early=(0, 0), late=(0, 0),
                energy=0, half=(0, 0))


class TrackUnit:
    """The tracking unit for every channel."""

    def __init__(self, channels, codes):
        self.codes = codes                 # code table: entry -> 64 chips (0 or 1)
        self.track = [reset_track() for _ in range(channels)]
        self.corr = [reset_corr() for _ in range(channels)]
        self.pending = [0] * channels
        self.store = [None] * channels
        self.lock = [0] * channels

    # Search result of a detection, in the cycle after m_valid
    def handoff(self, channel, sidx, gen, phase, code_bin):
        self.store[channel] = (sidx, gen, phase, code_bin)
        self.pending[channel] = 1

    def lock_report(self, channel, value):
        self.lock[channel] = value

    # rst_n clears the flags and leaves the rows, which the next clear resets
    def reset(self):
        self.pending = [0] * len(self.pending)
        self.lock = [0] * len(self.lock)

    # ------------------------------------------------------------------
    # One beat
    # ------------------------------------------------------------------
    def beat(self, tag, mf, clip, freq, rssi):
        ch = tag["ch"]
        sidx, gen = tag["sidx"], tag["gen"]
        clear, reacq, in_frame = tag["clr"], tag["reacq"], tag["track"]
        restart = clear or reacq
        chips = self.codes[tag["code"]]
        old = self.track[ch]
        state_before = SEARCH if clear else old["state"]

        # rows of the beat
        if clear:
            t, c = reset_track(), reset_corr()
        elif reacq:
            t = reset_track()
            c = dict(self.corr[ch])
        else:
            t, c = dict(old), dict(self.corr[ch])
        t["arms"] = list(t["arms"])
        t["ring"] = list(t["ring"])

        # handoff
        pend = self.pending[ch]
        row = self.store[ch]
        take = False
        if pend and row is not None:
            ho_sidx, ho_gen, ho_phase, ho_bin = row
            take = (ho_gen == gen and sidx == (ho_sidx + HANDOFF_DELAY) & 0xFFFF
                    and not restart and state_before == SEARCH)
            if take or restart or ho_gen != gen:
                self.pending[ch] = 0

        state = t["state"]
        searching = state == SEARCH
        pulling = state == PULL_IN
        tracking = state == TRACK and not in_frame
        work = t["close"] and t["open"] and not searching
        fll_resume = t["fll"] and not searching
        lock_read = self.lock[ch]

        # code NCO
        step = STEP_NOMINAL + t["rate"]
        advanced = t["frac"] + step
        carry = (not searching) and (not take) and advanced >= WRAP
        excess = advanced - WRAP
        lag = 4096 if excess >= (1 << 23) else (excess >> 11)
        index = t["count"]
        if take:
            offset = (2 * ho_phase + 4 - sidx) & 0xFF
            first_chip = offset + 256 if offset < FIRST_CHIP else offset
            lead = (first_chip - 2) >> 1
            frac_step = 0 if first_chip & 1 else STEP_NOMINAL
            count_step = (LAST_POINT - lead) & 0xFF
        elif searching:
            frac_step, count_step = t["frac"], t["count"]
        elif carry:
            frac_step = excess
            count_step = 0 if index == LAST_POINT else (index + 1) & 0xFF
        else:
            frac_step, count_step = advanced, index
        open_now = 0 if take else (t["open"] or t["close"])
        close_now = t["close"]

        # interpolated point
        hist = c["hist"]
        xs = [hist[2], hist[1], hist[0], mf]
        y = (farrow([v[0] for v in xs], lag), farrow([v[1] for v in xs], lag))
        accumulate = carry and open_now
        on_time = index % 2 == 0
        chip_index = (index >> 1) & 63

        def signed(value, chip):
            return (-value[0], -value[1]) if chip else value

        def add(a, b):
            return (wrap(a[0] + b[0], 22), wrap(a[1] + b[1], 22))

        if close_now:
            prompt, first, late, energy = (0, 0), (0, 0), (0, 0), 0
            early = signed(c["half"], chips[0])
        else:
            prompt, first, early, late, energy = (c["prompt"], c["first"], c["early"], c["late"],
                                                  c["energy"])
        half = c["half"]
        sums_in = (c["prompt"], c["first"], c["early"], c["late"], c["energy"])
        if accumulate and on_time:
            v = signed(y, chips[chip_index])
            prompt = add(prompt, v)
            if chip_index < 32:
                first = add(first, v)
            energy += (y[0] >> ENERGY_SHIFT) ** 2 + (y[1] >> ENERGY_SHIFT) ** 2
        if accumulate and not on_time:
            late = add(late, signed(y, chips[chip_index]))
            if chip_index != 63:
                early = add(early, signed(y, chips[(chip_index + 1) & 63]))
        if carry and not on_time:
            half = y
        close_next = 1 if (carry and index == LAST_POINT) else 0
        phase_new = t["phase"]
        if accumulate and index == 0:
            phase_new = ((((sidx - 1) & 0xFF) << 8) - (lag >> 4)) & 0xFFFF

        # symbol work
        dll_step = 0
        rate_next, below_next, pull_next, was_lock_next = t["rate"], t["below"], t["pull"], t["was_lock"]
        floor_next, arms_next = t["floor"], t["arms"]
        store = done = leave = False
        fll_entry = 0
        symbol = (0, 0)
        prompt_v = (0, 0)
        if work:
            s_prompt, s_first, s_early, s_late, s_energy = sums_in
            pv = (s_prompt[0] >> V_SHIFT, s_prompt[1] >> V_SHIFT)
            fv = (s_first[0] >> V_SHIFT, s_first[1] >> V_SHIFT)
            sv = (wrap(s_prompt[0] - s_first[0], 22) >> V_SHIFT,
                  wrap(s_prompt[1] - s_first[1], 22) >> V_SHIFT)
            ev = (s_early[0] >> V_SHIFT, s_early[1] >> V_SHIFT)
            lv = (s_late[0] >> V_SHIFT, s_late[1] >> V_SHIFT)
            prompt_v = pv
            p_pow = pv[0] ** 2 + pv[1] ** 2
            e_pow = ev[0] ** 2 + ev[1] ** 2
            l_pow = lv[0] ** 2 + lv[1] ** 2
            fresh = t["fresh"]
            floor = t["floor"]
            floor_next = s_energy if fresh else floor + ((s_energy - floor) >> FLOOR_LEAK)
            low = (p_pow << 2) < floor_next
            arms = t["arms"]
            arms_next = [pw if fresh else arm + ((pw - arm) >> ARM_LEAK)
                         for arm, pw in zip(arms, (e_pow, p_pow, l_pow))]
            settled = arms_next[1] >= arms_next[0] and arms_next[1] >= arms_next[2]

            # DLL
            numerator = (e_pow - l_pow) >> 1
            denominator = max((e_pow + l_pow) >> 1, 1)
            q = leading_one(denominator)
            r = ((denominator >> (q - 3)) & 7) if q >= 3 else 0
            scaled = numerator * RECIPROCAL[r]
            err = wrap(scaled >> (q - 4) if q >= 4 else scaled << (4 - q), 16)
            if pulling:
                dll_step = err << PHASE_GAIN_PULL
                rate_step = (err + 2) >> RATE_GAIN_PULL
            else:
                dll_step = err << PHASE_GAIN
                rate_step = (err + 16) >> RATE_GAIN
            rate_next = max(-RATE_LIMIT, min(RATE_LIMIT, t["rate"] + rate_step))

            # FLL
            cross_re = sv[0] * fv[0] + sv[1] * fv[1]
            cross_im = sv[1] * fv[0] - sv[0] * fv[1]
            angle = cordic_angle(cross_re, cross_im, FLL_STEPS)
            fll_entry = wrap(angle + (1 << (FLL_SHIFT - 1)), 20) >> FLL_SHIFT

            # decisions
            below = t["below"]
            below_count = (below if below == 7 else below + 1) if low else 0
            pull_count = min(t["pull"] + 1, 31)
            abandon = below_count >= ABANDON_RUN
            pull_done = pull_count >= PULL_FULL and settled and not abandon
            pull_late = pull_count >= PULL_TIMEOUT and not abandon and not pull_done
            lost = t["was_lock"] and not lock_read
            below_next = below_count
            if pulling:
                pull_next = pull_count
            if tracking:
                was_lock_next = lock_read
            store = pulling and pull_count > PULL_SKIP
            done = pulling and pull_done
            leave = (pulling and (abandon or pull_late)) or (tracking and (abandon or lost))

            # symbol handed on, rotated by the pull-in phase out of PULL_IN
            if pulling:
                symbol = pv
            else:
                sin, cos = sin_cos(t["theta"])
                re = pv[0] * cos + pv[1] * sin
                im = pv[1] * cos - pv[0] * sin
                symbol = (sat((re + 1024) >> 11, 16), sat((im + 1024) >> 11, 16))

        # pull-in estimate, one step per beat after the pull-in
        run = (not searching) and (not work) and (not take)
        est = t["est"]
        est_entry = None
        theta_next = t["theta"]
        if run and est:
            self._estimate(t, est)
            if est == 4:
                est_entry = t["entry"]
            if est == EST_LAST:
                theta_next = t["theta_new"]
            t["est"] = 0 if est == EST_LAST else est + 1

        # state
        raise_event = leave and not t["gone"] and not in_frame
        enter_track = done and not t["gone"] and not in_frame
        if restart:
            state_after = SEARCH
        elif take:
            state_after = PULL_IN
        elif in_frame:
            state_after = FRAME
        elif enter_track:
            state_after = TRACK
        else:
            state_after = state

        # FLL history
        if restart:
            entry = 0
        elif take:
            entry = wrap(ho_bin * BIN_STEP, 18)
        elif est_entry is not None:
            entry = est_entry
        elif fll_resume:
            entry = t["fll_entry"]
        else:
            entry = 0
        history = dict(ch=ch, gen=gen, sidx=sidx, entries=(entry, t["prev0"], t["prev1"]))

        # result
        idle = state_after == SEARCH and (sidx & 0xFF) == 0xFF
        symbol_out = work and not restart
        result = None
        clip_any = t["clip"] or clip
        if restart or idle or symbol_out:
            settle = symbol_out and (pulling or t["settle"])
            squelch = symbol_out and not t["gone"] and not raise_event
            result = dict(ch=ch, sidx=sidx, i=symbol[0] if symbol_out else 0,
                          q=symbol[1] if symbol_out else 0, settle=int(bool(settle)),
                          sq=int(bool(squelch)), clip=int(bool(clip_any)), freq=freq, rssi=rssi,
                          state=state_after, phase=0 if state_after == SEARCH else t["phase"],
                          nosync=int(bool(reacq and not clear and state_before in (PULL_IN, TRACK))))
        event = dict(ch=ch, index=tag["idx"] & 15, gen=gen, sidx=sidx) if raise_event else None

        # write-back
        n = dict(t)
        n["state"] = state_after
        n["gone"] = int(bool(t["gone"] or raise_event))
        n["open"] = int(bool(open_now))
        n["close"] = close_next
        n["fresh"] = int(bool(take or (t["fresh"] and not work)))
        n["settle"] = int(bool(enter_track or (t["settle"] and not work)))
        n["was_lock"] = 0 if enter_track else int(bool(was_lock_next))
        n["clip"] = int(bool(clip_any and result is None))
        n["count"] = count_step
        n["frac"] = wrap(frac_step + dll_step, 26)
        n["rate"] = 0 if take else rate_next
        n["pull"] = 0 if take else pull_next
        n["below"] = 0 if (take or enter_track) else below_next
        n["phase"] = phase_new
        n["prev0"], n["prev1"] = entry, t["prev0"]
        n["floor"] = floor_next if work else t["floor"]
        n["arms"] = arms_next if work else t["arms"]
        n["theta"] = 0 if take else theta_next
        n["fll"] = int(bool(work and not pulling))
        n["fll_entry"] = fll_entry
        if store:
            n["ring"][(pull_next - 1) & 7] = prompt_v
        if take:
            n["est"] = 0
        if enter_track:
            n["est"] = 1
        self.track[ch] = n
        self.corr[ch] = dict(hist=[mf, hist[0], hist[1]], prompt=prompt, first=first, early=early,
                             late=late, energy=energy, half=half)
        return result, event, history

    # ------------------------------------------------------------------
    # Pull-in estimate steps
    # ------------------------------------------------------------------
    def _estimate(self, t, est):
        ring, pull = t["ring"], t["pull"]
        z = [ring[(pull + i) & 7] for i in range(8)]

        def conj_product(a, b):
            return a[0] * b[0] + a[1] * b[1], a[1] * b[0] - a[0] * b[1]

        if est == 1:
            r1 = [0, 0]
            for i in range(7):
                re, im = conj_product(z[i + 1], z[i])
                r1[0] -= re
                r1[1] -= im
            r4 = [0, 0]
            for i in range(4):
                re, im = conj_product(z[i + 4], z[i])
                r4[0] += re
                r4[1] += im
            t["r1"], t["r4"] = tuple(r1), tuple(r4)
        elif est == 3:
            t["a1"] = cordic_angle(t["r1"][0], t["r1"][1], 12)
        elif est == 4:
            a4 = cordic_angle(t["r4"][0], t["r4"][1], 12)
            a1 = t["a1"]
            diff = wrap(4 * a1 - a4 + (1 << 19), 23)
            t4 = wrap(a4 + ((diff >> 20) << 20), 23)
            t["t4"] = t4
            t["entry"] = wrap(t4 + (1 << (ENTRY_SHIFT - 1)), 23) >> ENTRY_SHIFT
        elif est == 5:
            acc = [0, 0]
            for i in range(8):
                spin = ((7 - 2 * i) * t["t4"]) >> 3
                sin, cos = sin_cos((spin >> 10) & 1023)
                re = z[i][0] * cos - z[i][1] * sin
                im = z[i][0] * sin + z[i][1] * cos
                sign = -1 if i & 1 else 1
                acc[0] += sign * re
                acc[1] += sign * im
            t["spin"] = tuple(acc)
        elif est == EST_LAST:
            angle = cordic_angle(t["spin"][0], t["spin"][1], 12)
            load = (t["t4"] * LOAD_NUM) >> LOAD_SHIFT
            t["theta_new"] = (wrap(angle + load, 20) >> 10) & 1023
