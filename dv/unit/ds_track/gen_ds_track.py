#!/usr/bin/env python3
# ============================================================================
# gen_ds_track.py : stimulus and expected results of the DS tracking unit
# ============================================================================
"""Writes the timed inputs of mtk_ds_track (beats, handoffs, lock reports and
derotator history reads) and the results, events and history rows that the
integer model of the unit gives for them."""

import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(
    os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model", "ds"))
import ds_track_ref as ref  # noqa: E402

SLOT = 16
CHANNELS = 8
SYMBOL = 256
HANDOFF_LAT = 112          # search result after the detecting beat's s_valid
LOCK_LAT = 32              # PLL result after the unit's s_valid
HISTORY_READ = 28          # derotator read before the unit's s_valid
HISTORY_WRITE = 14         # history write after the unit's s_valid
AMPLITUDE = 2000.0


# ----------------------------------------------------------------------------
# Matched-filter output of a spread burst
# ----------------------------------------------------------------------------
def raised_cosine(tau):
    beta = 0.25
    tau = np.asarray(tau, dtype=float)
    edge = np.abs(np.abs(tau) - 1 / (2 * beta)) < 1e-9
    value = np.sinc(tau) * np.cos(np.pi * beta * tau) / np.where(edge, 1.0, 1 - (2 * beta * tau) ** 2)
    return np.where(edge, np.pi / 4 * np.sinc(1 / (2 * beta)), value)


def burst(length, chips, symbols, chip0, freq_hz, phase, rng, snr_db=None, noise_only=False):
    """mf output samples 0 .. length - 1 of one channel.

    chips   64 values of +1 or -1; symbols the data (+1 or -1); chip0 the
    sample (may be fractional) of chip 0 of symbol 0."""
    n = np.arange(length)
    out = np.zeros(length, dtype=complex)
    if not noise_only:
        stream = (np.asarray(symbols, dtype=float)[:, None] * chips[None, :]).ravel()
        for k, value in enumerate(stream):
            centre = chip0 + 4 * k
            low, high = int(max(0, np.floor(centre - 40))), int(min(length, np.ceil(centre + 41)))
            if low < high:
                out[low:high] += value * raised_cosine((n[low:high] - centre) / 4.0)
        out *= AMPLITUDE * np.exp(1j * (2 * np.pi * freq_hz * n / 38400.0 + phase))
    if snr_db is not None or noise_only:
        sigma = AMPLITUDE / np.sqrt(2 * 10 ** ((snr_db if snr_db is not None else 0) / 10))
        out += sigma * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
    return np.clip(np.round(out.real), -32768, 32767).astype(int), \
        np.clip(np.round(out.imag), -32768, 32767).astype(int)


# ----------------------------------------------------------------------------
# Scenario description
# ----------------------------------------------------------------------------
class Channel:
    """Beats of one channel: samples, clears and handoffs by SIDX."""

    def __init__(self, ch, code, samples, handoffs, clears=(), reacqs=(), frames=()):
        self.ch = ch
        self.code = code
        self.samples = samples             # (i, q) arrays indexed by beat number
        self.handoffs = dict(handoffs)      # beat number of detection -> (phase, bin)
        self.clears = set(clears)           # beat numbers that carry CLR
        self.reacqs = set(reacqs)           # beat numbers with a forced REACQ
        self.frames = set(frames)
        self.idx = 0
        self.sidx = 0
        self.gen = 0
        self.pending_reacq = None
        self.track = 0
        self.restart = False


def run(channels, schedule, codes, lock_rule, stim_dir, reset=None):
    """Drives the model over (cycle, channel index) beats and writes files.

    reset (cycle, length) holds rst_n low over those cycles. The beat in
    flight is lost, the flags clear, and every channel restarts with a clear
    at its first beat after the reset."""
    unit = ref.TrackUnit(CHANNELS, codes)
    timed = []            # (cycle, order, kind, payload) of inputs
    results, events, history = [], [], []
    pending = []          # (cycle, order, kind, payload) not yet applied to the model
    order = 0

    def push(cycle, kind, payload):
        nonlocal order
        order += 1
        timed.append((cycle, order, kind, payload))
        pending.append((cycle, order, kind, payload))

    beat_number = {c.ch: 0 for c in channels}
    reset_done = False
    history_rows = {}
    if reset is not None:
        timed.append((reset[0], -1, "Z", reset))
    for cycle, index in schedule:
        if reset is not None and cycle >= reset[0] and not reset_done:
            reset_done = True
            pending[:] = [item for item in pending if item[0] < reset[0]]
            pending.sort()
            while pending:
                _, _, kind, payload = pending.pop(0)
                if kind == "H":
                    unit.handoff(*payload)
                elif kind == "L":
                    unit.lock_report(*payload)
            timed[:] = [item for item in timed
                        if item[2] not in "HL" or item[0] < reset[0]]
            lost = [item for item in timed if item[2] == "B" and reset[0] - 16 < item[0] < reset[0]]
            for item in lost:
                drop = item[3][0]["ch"], item[3][0]["sidx"]
                results[:] = [r for r in results if (r["ch"], r["sidx"]) != drop]
                history[:] = [h for h in history if (h["ch"], h["sidx"]) != drop]
                events[:] = [e for e in events if (e["ch"], e["sidx"]) != drop]
            for rows_of in history_rows.values():
                rows_of[:] = [item for item in rows_of if item[0] < reset[0]]
            unit.reset()
            for other in channels:
                other.restart = True
                other.idx = 0
        chan = channels[index]
        number = beat_number[chan.ch]
        beat_number[chan.ch] += 1
        if number >= len(chan.samples[0]):
            continue

        # inputs of earlier cycles reach the model first
        pending.sort()
        while pending and pending[0][0] < cycle:
            _, _, kind, payload = pending.pop(0)
            if kind == "H":
                unit.handoff(*payload)
            elif kind == "L":
                unit.lock_report(*payload)

        clear = number in chan.clears or number == 0 or chan.restart
        chan.restart = False
        if clear:
            chan.sidx = 0
            chan.gen = (chan.gen + 1) & 15
            chan.track = 0
            chan.pending_reacq = None
        reacq = False
        if chan.pending_reacq is not None and chan.idx >= chan.pending_reacq:
            reacq = True
            chan.pending_reacq = None
        if number in chan.reacqs:
            reacq = True
        if reacq:
            chan.track = 0
        if number in chan.frames:
            chan.track = 1
        tag = dict(ch=chan.ch, idx=chan.idx, sidx=chan.sidx, gen=chan.gen, clr=int(clear),
                   reacq=int(reacq and not clear), track=chan.track, code=chan.code)
        mf = (int(chan.samples[0][number]), int(chan.samples[1][number]))
        clip = int(number % 97 == 5)
        freq = (number * 7) & 0xFFFF
        rssi = (chan.ch * 16 + number) & 0xFF

        # derotator read of the history row before the unit's beat, which
        # sees the rows written before its cycle
        read_cycle = cycle - HISTORY_READ
        read = None
        for written, row in history_rows.get(chan.ch, []):
            if written < read_cycle:
                read = row
        expect_ok, expect_entry = 0, 0
        target = (chan.sidx - 3) & 0xFFFF
        if chan.sidx >= 3 and read is not None:
            row_gen, row_sidx, entries = read
            if row_gen == chan.gen:
                age = (row_sidx - target) & 0xFFFF
                if age <= 2:
                    expect_ok, expect_entry = 1, entries[age]
                else:
                    expect_ok, expect_entry = 2, 0
        timed.append((read_cycle, 0, "R", (chan.ch, expect_ok, expect_entry, target)))

        result, event, row = unit.beat(tag, mf, clip, freq, rssi)
        timed.append((cycle, 0, "B", (tag, mf, clip, freq, rssi)))
        history.append(row)
        rows_of = history_rows.setdefault(chan.ch, [])
        rows_of.append((cycle + HISTORY_WRITE, (row["gen"], row["sidx"], row["entries"])))
        del rows_of[:-4]
        if result is not None:
            results.append(result)
            push(cycle + LOCK_LAT, "L", (chan.ch, lock_rule(result)))
        if event is not None:
            events.append(event)
            chan.pending_reacq = chan.idx + 8
        if number in chan.handoffs:
            phase, code_bin = chan.handoffs[number]
            push(cycle + HANDOFF_LAT, "H", (chan.ch, chan.sidx, chan.gen, phase, code_bin))
        chan.idx += 1
        chan.sidx = (chan.sidx + 1) & 0xFFFF

    write_files(stim_dir, timed, results, events, history, codes)
    return results, events, history


def write_files(stim_dir, timed, results, events, history, codes):
    timed.sort(key=lambda item: (item[0], item[1]))
    with open(os.path.join(stim_dir, "stim.txt"), "w") as out:
        for cycle, _, kind, payload in timed:
            if kind == "B":
                tag, mf, clip, freq, rssi = payload
                out.write("B %x %x %x %x %x %x %x %x %x %x %x %x %x %x\n" % (
                    cycle, tag["ch"], tag["idx"], tag["sidx"], tag["gen"], tag["clr"],
                    tag["reacq"], tag["track"], tag["code"], mf[0] & 0xFFFF, mf[1] & 0xFFFF,
                    clip, freq, rssi))
            elif kind == "H":
                ch, sidx, gen, phase, code_bin = payload
                out.write("H %x %x %x %x %x %x 0 0 0 0 0 0 0 0\n" % (
                    cycle, ch, sidx, gen, phase, code_bin & 0x7F))
            elif kind == "L":
                ch, value = payload
                out.write("L %x %x %x 0 0 0 0 0 0 0 0 0 0 0\n" % (cycle, ch, value))
            elif kind == "Z":
                out.write("Z %x %x 0 0 0 0 0 0 0 0 0 0 0 0\n" % (cycle, payload[1]))
            else:
                ch, expect_ok, entry, target = payload
                out.write("R %x %x %x %x %x 0 0 0 0 0 0 0 0 0\n" % (
                    cycle, ch, expect_ok, entry & 0x3FFFF, target))
    with open(os.path.join(stim_dir, "codes.txt"), "w") as out:
        for chips in codes:
            word = sum(bit << n for n, bit in enumerate(chips))
            out.write("%016x\n" % word)
    with open(os.path.join(stim_dir, "results.txt"), "w") as out:
        for r in results:
            side = (r["settle"] << 26) | (r["freq"] << 10) | (r["clip"] << 9) | (r["sq"] << 8) | r["rssi"]
            out.write("%x %x %x %x %x %x %x %x\n" % (r["ch"], r["sidx"], r["i"] & 0xFFFF,
                                                    r["q"] & 0xFFFF, side, r["state"], r["phase"],
                                                    r["nosync"]))
    with open(os.path.join(stim_dir, "events.txt"), "w") as out:
        for e in events:
            out.write("%x %x %x\n" % (e["ch"], e["index"], e["gen"]))
    with open(os.path.join(stim_dir, "history.txt"), "w") as out:
        for h in history:
            e0, e1, e2 = (value & 0x3FFFF for value in h["entries"])
            row = (h["gen"] << 70) | (h["sidx"] << 54) | (e2 << 36) | (e1 << 18) | e0
            out.write("%x %019x\n" % (h["ch"], row))


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------
def code_bits(rng):
    return [int(b) for b in rng.integers(0, 2, 64)]


def chips_of(bits):
    return np.array([-1.0 if b else 1.0 for b in bits])


def lock_track(result):
    """PLL lock as reported back: locked on every symbol out of SETTLE."""
    return int(result["state"] in (ref.TRACK, ref.FRAME) and result["sq"] and not result["settle"])


def burst_channel(ch, code, bits, rng, beats, symbol0_chip, detect_symbol, freq_hz=3.0,
                  snr_db=12.0, noise_only=False, code_bin=0, slip=0, **extra):
    """A channel whose burst has chip 0 of symbol 0 at sample symbol0_chip and
    whose detection is the odd half after the last chip of detect_symbol."""
    data = np.array([(-1) ** m for m in range(64)] +
                    list(rng.choice([-1, 1], 200)), dtype=float)
    samples = burst(beats, chips_of(bits), data, symbol0_chip, freq_hz, 0.7, rng, snr_db,
                    noise_only)
    last = int(np.round(symbol0_chip)) + SYMBOL * detect_symbol + 252
    t = last // 2 + slip
    detect = 2 * t + 2
    return Channel(ch, code, samples, {detect: (t % 128, code_bin)}, **extra), data


def slots(count, spacing, start=64):
    return [start + spacing * k for k in range(count)]


def scenario(name, rng, stim_dir):
    codes = [code_bits(rng) for _ in range(16)]
    if name in ("clean", "spaced"):
        beats = 48 * SYMBOL
        chan, data = burst_channel(3, 5, codes[5], np.random.default_rng(7), beats, 1002.3, 3)
        if name == "clean":
            schedule = [(c, 0) for c in slots(beats, SLOT)]
            channels = [chan]
        else:
            noise = Channel(6, 2, burst(beats, chips_of(codes[2]), [], 0, 0, 0,
                                        np.random.default_rng(9), 0.0, True), {})
            schedule = []
            for k in range(beats):
                base = 64 + 10 * SLOT * k
                schedule.append((base, 0))
                schedule.append((base + 3 * SLOT, 1))
            channels = [chan, noise]
        results, _, _ = run(channels, schedule, codes, lock_track, stim_dir)
        check_clean(results, data, 3)
        if name == "spaced":
            # the same burst with its beats back to back gives the same results
            alone, _ = burst_channel(3, 5, codes[5], np.random.default_rng(7), beats, 1002.3, 3)
            scratch = os.path.join(stim_dir, "alone")
            os.makedirs(scratch, exist_ok=True)
            reference, _, _ = run([alone], [(c, 0) for c in slots(beats, SLOT)], codes, lock_track,
                                  scratch)
            mine = [r for r in results if r["ch"] == 3]
            assert mine == reference, "channel 3 differs with its beats spaced"
    elif name == "fault":
        # handoff at SIDX 1008, bin +20, beats 2,048 clocks apart
        beats = 1040
        detect = 1000
        samples = burst(beats, chips_of(codes[1]), [], 0, 0, 0, rng, 20.0, True)
        chan = Channel(2, 1, samples, {detect: (100, 20)})
        schedule = [(c, 0) for c in slots(beats, 2048)]
        _, _, history = run([chan], schedule, codes, lock_track, stim_dir)
        rows = {h["sidx"]: h["entries"] for h in history}
        assert rows[1008][0] == 20 * 2048 and rows[1010][2] == 20 * 2048, "handoff entry lost"
    elif name == "noise":
        beats = 60 * SYMBOL
        chan, _ = burst_channel(4, 7, codes[7], rng, beats, 1002.0, 3, noise_only=True)
        schedule = [(c, 0) for c in slots(beats, SLOT)]
        results, events, _ = run([chan], schedule, codes, lambda result: 0, stim_dir)
        assert len(events) == 1, "noise handoff not abandoned once"
        assert any(r["nosync"] for r in results), "REACQ beat not counted"
    elif name == "clear_reacq":
        beats = 40 * SYMBOL
        first, _ = burst_channel(1, 3, codes[3], rng, beats, 1002.7, 3,
                                 clears=[2 * 1002 + 6 * SYMBOL])
        second, _ = burst_channel(5, 9, codes[9], rng, beats, 600.2, 2,
                                  reacqs=[600 + 7 * SYMBOL + 77])
        # the cleared channel is handed off again at a code phase that does
        # not fit its burst, so the abandon rule ends that pull-in
        start = 2 * 1002 + 6 * SYMBOL
        first.handoffs[start + 2 * (SYMBOL * 3) + 10] = ((1002 + 3 * SYMBOL + 126) % 128, -3)
        schedule = []
        for k in range(beats):
            schedule.append((64 + 2 * SLOT * k, 0))
            schedule.append((64 + 2 * SLOT * k + SLOT, 1))
        results, events, _ = run([first, second], schedule, codes, lock_track, stim_dir)
        assert any(r["ch"] == 5 and r["nosync"] for r in results), "REACQ in pull-in not counted"
    elif name == "reset":
        # rst_n in the middle of a beat of a tracked burst, a clear of each
        # channel in the first cycle after it, and a new handoff of the burst
        beats = 40 * SYMBOL
        burst_ch, _ = burst_channel(0, 4, codes[4], np.random.default_rng(41), beats, 700.4, 2)
        noise = Channel(5, 2, burst(beats, chips_of(codes[2]), [], 0, 0, 0,
                                    np.random.default_rng(42), 0.0, True), {})
        stop = 18 * SYMBOL
        schedule = []
        for k in range(stop):
            schedule.append((64 + 2 * SLOT * k, 0))
            if k < stop - 1:
                schedule.append((64 + 2 * SLOT * k + SLOT, 1))
        reset_cycle = 64 + 2 * SLOT * (stop - 1) + 5
        restart = reset_cycle + 3
        for k in range(beats - stop):
            schedule.append((restart + 2 * SLOT * k, 0))
            schedule.append((restart + 2 * SLOT * k + SLOT, 1))
        # beat stop - 1 of the burst channel is lost, beat stop clears
        first = stop
        chip63 = 700 + 252 + SYMBOL * 22
        t = (chip63 - first) // 2
        burst_ch.handoffs[first + 2 * t + 2] = (t % 128, 0)
        results, events, _ = run([burst_ch, noise], schedule, codes, lock_track, stim_dir,
                                 reset=(reset_cycle, 3))
        mine = [r for r in results if r["ch"] == 0]
        clears = [k for k, r in enumerate(mine) if r["sidx"] == 0]
        assert len(clears) == 2, "no clear after the reset"
        before = [r["state"] for r in mine[:clears[1]]]
        after = [r["state"] for r in mine[clears[1]:]]
        assert ref.TRACK in before and ref.TRACK in after, "burst not tracked around the reset"
    elif name == "frame_lock":
        # a frame opened by the synchronizer's TRACK bit and closed by its
        # REACQ on one channel, LOCK falling in TRACK on the other
        beats = 36 * SYMBOL
        framed, _ = burst_channel(2, 6, codes[6], np.random.default_rng(51), beats, 1002.3, 3,
                                  frames=[22 * SYMBOL], reacqs=[30 * SYMBOL + 9])
        dropped, _ = burst_channel(6, 8, codes[8], np.random.default_rng(52), beats, 801.6, 2)
        locked = {"count": 0}

        def lock_rule(result):
            if result["ch"] == 6 and lock_track(result):
                locked["count"] += 1
                return int(locked["count"] <= 3)
            return lock_track(result)

        schedule = []
        for k in range(beats):
            schedule.append((64 + 2 * SLOT * k, 0))
            schedule.append((64 + 2 * SLOT * k + SLOT, 1))
        results, events, _ = run([framed, dropped], schedule, codes, lock_rule, stim_dir)
        states = [r["state"] for r in results if r["ch"] == 2]
        assert ref.FRAME in states, "no FRAME symbols"
        assert [e["ch"] for e in events] == [6], "LOCK falling not raised once"
    elif name == "two_channels":
        beats = 40 * SYMBOL
        one, data_one = burst_channel(0, 4, codes[4], np.random.default_rng(21), beats, 700.4, 2,
                                      code_bin=-5)
        two, data_two = burst_channel(7, 11, codes[11], np.random.default_rng(22), beats, 1300.9,
                                      4, freq_hz=-4.0, code_bin=12)
        schedule = []
        for k in range(beats):
            schedule.append((64 + 2 * SLOT * k, 0))
            schedule.append((64 + 2 * SLOT * k + SLOT, 1))
        results, _, _ = run([one, two], schedule, codes, lock_track, stim_dir)
        check_clean(results, data_one, 0)
        check_clean(results, data_two, 7)
    else:
        raise SystemExit("unknown scenario " + name)


def check_clean(results, data, ch):
    """Independent sanity of the model: states reach TRACK and the prompts
    follow the alternating preamble. The carrier loop is open in the unit
    bench, so the decisions are made differentially."""
    mine = [r for r in results if r["ch"] == ch and r["state"] != ref.SEARCH]
    states = [r["state"] for r in mine]
    assert ref.TRACK in states, "channel %d never reached TRACK" % ch
    track = [complex(wrap16(r["i"]), wrap16(r["q"])) for r in mine
             if r["state"] == ref.TRACK and not r["settle"]]
    assert len(track) >= 8, "too few TRACK symbols on channel %d" % ch
    turns = [(b * a.conjugate()).real < 0 for a, b in zip(track, track[1:])]
    assert all(turns), "channel %d prompts do not follow the preamble" % ch


def wrap16(value):
    return value - 65536 if value >= 32768 else value


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    scenario(args.scenario, np.random.default_rng(args.seed), args.out)


if __name__ == "__main__":
    main()
