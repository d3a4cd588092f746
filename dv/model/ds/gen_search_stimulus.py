#!/usr/bin/env python3
# ============================================================================
# gen_search_stimulus.py : code search beats and expected results
# ============================================================================
"""Writes one code search test into --out:

    codes.hex    code table, one 64-bit word per entry, bit n = chip n
    beats.txt    one line per beat: idle slots before it, tag, mf_i, mf_q (hex);
                 idle -1 resets the unit with earlier beats in flight and
                 presents the beat in the first cycle after the reset
    expect.txt   one line per beat, from the reference model:
                 channel half known energy searching det phase bin sum looks
                 floor row(hex) count k0 p0 k1 p1 ...
    truth.txt    bursts sent: channel, first chip at this beat of the channel,
                 aligned code phase, nearest bin, Eb/N0 or Es/N0 in dB
    detections.txt  model detections: beat, channel, beat of the channel,
                 phase, bin, sum, looks, floor
    summary.txt  counts of the scenario

count is zero when the window of the beat is not complete. The testbench
compares bins and energy only when it is not."""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ds_search_ref as ref  # noqa: E402

CODE_FILE = os.path.join(ref.ROOT, "dv", "tests", "cases", "ds_codes.txt")
BEAT_RATE = 38400.0
SPS = 4
ROLL_OFF = 0.25
SPAN = 8
MF_MAX = 32767
NOISE_LSB = 2.5
STRONG_LSB = 4.0


# ============================================================================
# Matched-filter synthesizer
# ============================================================================
def rrc_taps():
    taps = []
    for n in range(-SPAN * SPS, SPAN * SPS + 1):
        t = n / SPS
        b = ROLL_OFF
        if abs(t) < 1e-9:
            v = 1.0 + b * (4.0 / math.pi - 1.0)
        elif abs(1.0 - (4.0 * b * t) ** 2) < 1e-9:
            v = b / math.sqrt(2.0) * ((1 + 2 / math.pi) * math.sin(math.pi / (4 * b))
                                      + (1 - 2 / math.pi) * math.cos(math.pi / (4 * b)))
        else:
            v = (math.sin(math.pi * t * (1 - b)) + 4 * b * t * math.cos(math.pi * t * (1 + b))) \
                / (math.pi * t * (1 - (4 * b * t) ** 2))
        taps.append(v)
    taps = np.array(taps)
    return taps / math.sqrt((taps ** 2).sum())


def centred(x, taps):
    return np.convolve(x, taps)[len(taps) // 2:len(taps) // 2 + len(x)]


class Burst:
    """Spread symbols starting at beat index start (chip 0 of symbol 0)."""

    def __init__(self, start, word, symbols, freq, ebn0_db=None, amplitude=None):
        self.start = start
        self.word = word
        self.symbols = symbols
        self.freq = freq
        self.ebn0_db = ebn0_db
        self.amplitude = amplitude


def synthesize(rng, beats, bursts, noise_lsb, chips=64):
    """Matched-filter output of one channel at every beat, complex integers."""
    taps = rrc_taps()
    sigma = noise_lsb * 128.0
    impulses = np.zeros(beats, dtype=complex)
    for burst in bursts:
        if burst.amplitude is not None:
            amplitude = burst.amplitude * 128.0
        else:
            ecn0 = 10.0 ** (burst.ebn0_db / 10.0) / chips
            amplitude = sigma * math.sqrt(2.0 * ecn0)
        code = np.array([1 - 2 * ((burst.word >> n) & 1) for n in range(chips)])
        data = np.array([1 if s % 2 == 0 else -1 for s in range(burst.symbols)])
        stream = np.outer(data, code).reshape(-1)
        chip_beats = burst.start + SPS * np.arange(len(stream))
        inside = chip_beats < beats
        shaped = np.zeros(beats, dtype=complex)
        shaped[chip_beats[inside]] = amplitude * stream[inside]
        shaped = centred(shaped, taps)
        theta = rng.uniform(0, 2 * math.pi)
        j = np.arange(beats)
        impulses += shaped * np.exp(1j * (2 * math.pi * burst.freq * j / BEAT_RATE + theta))
    noise = sigma * (rng.standard_normal(beats) + 1j * rng.standard_normal(beats))
    out = centred(impulses + noise, taps)
    re = np.clip(np.rint(out.real), -MF_MAX - 1, MF_MAX).astype(int)
    im = np.clip(np.rint(out.imag), -MF_MAX - 1, MF_MAX).astype(int)
    return re, im


def random_mf(rng, beats):
    """Random matched-filter words over the quantizer's range and past it."""
    re = np.rint(rng.normal(0, 500, beats)).astype(int)
    im = np.rint(rng.normal(0, 500, beats)).astype(int)
    wide = rng.random(beats) < 0.05
    re[wide] = rng.integers(-MF_MAX - 1, MF_MAX + 1, wide.sum())
    im[wide] = rng.integers(-MF_MAX - 1, MF_MAX + 1, wide.sum())
    edge = rng.random(beats) < 0.05
    steps = np.array([-960, -896, -832, -64, -63, 63, 64, 832, 895, 896])
    re[edge] = rng.choice(steps, edge.sum())
    im[edge] = rng.choice(steps, edge.sum())
    return re, im


def full_scale(word, beats, sign_i, sign_q, chips=64):
    """Line samples at +-7 that follow the code, the largest bins."""
    re = np.zeros(beats, dtype=int)
    im = np.zeros(beats, dtype=int)
    for j in range(beats):
        chip = 1 - 2 * ((word >> ((j // 4) % chips)) & 1)
        re[j] = sign_i * chip * 7 * 128
        im[j] = sign_q * chip * 7 * 128
    return re, im


# ============================================================================
# Channel plans and slot schedule
# ============================================================================
class Plan:
    """Beats of one channel: samples, SIDX, and per-beat events."""

    def __init__(self, channel, mf, code, thresh, sidx0=0):
        self.channel = channel
        self.re, self.im = mf
        self.code = code
        self.thresh = thresh
        self.sidx0 = sidx0
        self.events = {0: {"clr": 1, "sidx": sidx0}}

    def event(self, beat, **fields):
        self.events.setdefault(beat, {}).update(fields)

    def beats(self, cfg):
        out = []
        sidx = self.sidx0
        code, thresh = self.code, self.thresh
        for b in range(len(self.re)):
            fields = self.events.get(b, {})
            if fields.get("clr"):
                sidx = 0
            if "sidx" in fields:
                sidx = fields["sidx"]
            code = fields.get("code", code)
            thresh = fields.get("thresh", thresh)
            tag = ref.make_tag(cfg, self.channel, sidx % (1 << cfg.sidx_w),
                               clr=fields.get("clr", 0), reacq=fields.get("reacq", 0),
                               code=code, thresh=thresh)
            out.append((tag, int(self.re[b]), int(self.im[b])))
            sidx += 1
        return out


def schedule(rng, plans, cfg, mode, idle=0.0):
    """Interleaves the plans' beats into slots; returns (idle_before, tag, i, q)."""
    queues = [plan.beats(cfg) for plan in plans]
    heads = [0] * len(queues)
    slots = []
    waiting = 0
    if mode == "round_robin":
        for index in range(max(len(q) for q in queues)):
            for number, queue in enumerate(queues):
                if index < len(queue):
                    slots.append((0,) + queue[index])
        return slots
    while True:
        live = [n for n in range(len(queues)) if heads[n] < len(queues[n])]
        if not live:
            return slots
        if rng.random() < idle:
            waiting += 1 + int(rng.integers(0, 3))
            continue
        pick = live[int(rng.integers(0, len(live)))]
        slots.append((waiting,) + queues[pick][heads[pick]])
        heads[pick] += 1
        waiting = 0


# ============================================================================
# Scenarios
# ============================================================================
def symbol_beats(cfg):
    return cfg.chips * SPS


def aligned_phase(cfg, start):
    """Code phase of the hypothesis that ends on the last chip of a symbol."""
    return (start // 2 + 2 * (cfg.chips - 1)) % (2 * cfg.chips)


def scenario(name, rng, cfg, codes):
    sym = symbol_beats(cfg)
    looks = cfg.looks_m
    plans = []
    truth = []
    mode = "random"
    idle = 0.0
    num_channels = 4
    resets = 0

    def code_of(channel):
        return channel % cfg.codes

    def add_burst_plan(channel, beats, bursts, noise=NOISE_LSB, thresh=40, sidx0=0):
        mf = synthesize(rng, beats, bursts, noise)
        plan = Plan(channel, mf, code_of(channel), thresh, sidx0)
        plans.append(plan)
        for burst in bursts:
            truth.append((channel, burst.start, aligned_phase(cfg, burst.start + sidx0),
                          round(burst.freq / 75.0),
                          burst.ebn0_db if burst.ebn0_db is not None else -1))
        return plan

    if name == "fft_random":
        for channel in range(4):
            beats = 3 * sym
            plans.append(Plan(channel, random_mf(rng, beats), code_of(channel + 3), 40))
        plans[3].re[sym:2 * sym], plans[3].im[sym:2 * sym] = \
            full_scale(codes[code_of(6)], sym, 1, -1)
        idle = 0.2
    elif name == "back_to_back":
        num_channels = 4
        add_burst_plan(2, (looks + 8) * sym, [Burst(2 * sym + 40, codes[code_of(2)], looks + 5,
                                                     900.0, 14.0)])
        mode = "round_robin"
    elif name == "random_order":
        num_channels = 8
        for channel in range(8):
            start = int(rng.integers(0, sym)) * 2
            freq = float(rng.uniform(-2400, 2400))
            add_burst_plan(channel, (looks + 6) * sym, [Burst(sym + start, codes[code_of(channel)],
                                                              looks + 5, freq, 16.0)])
        idle = 0.3
    elif name == "channels_128":
        num_channels = 128
        for channel in range(128):
            plans.append(Plan(channel, random_mf(rng, 2 * sym), code_of(channel), 40))
        mode = "round_robin"
    elif name in ("detect_10db", "detect_20db", "detect_30db", "detect_40db"):
        db = int(name[7:9])
        for channel in range(4):
            start = 2 * int(rng.integers(0, sym // 2))
            freq = [-2250.0, -600.0, 1275.0, 2100.0][channel] + float(rng.uniform(-20, 20))
            if db == 10:
                burst = Burst(sym // 2 + start, codes[code_of(channel)], 64, freq, 10.0)
                add_burst_plan(channel, (looks + 22) * sym, [burst])
            else:
                noise = STRONG_LSB / math.sqrt(2.0 * 10.0 ** (db / 10.0) / cfg.chips)
                burst = Burst(sym // 2 + start, codes[code_of(channel)], 64, freq,
                              amplitude=STRONG_LSB)
                add_burst_plan(channel, (looks + 6) * sym, [burst], noise=noise)
                truth[-1] = truth[-1][:4] + (db,)
        idle = 0.1
    elif name == "handoff_10db":
        # many bursts at 10 dB, random code phase and carrier, each checked
        # for its handoff
        num_channels = 8
        for channel in range(8):
            start = sym // 2 + 2 * int(rng.integers(0, sym // 2))
            freq = float(rng.uniform(-2400, 2400))
            burst = Burst(start, codes[code_of(channel)], 64, freq, 10.0)
            add_burst_plan(channel, (looks + 18) * sym, [burst])
        idle = 0.05
    elif name == "noise_only":
        for channel in range(4):
            add_burst_plan(channel, 24 * sym, [], thresh=40)
        idle = 0.1
    elif name == "clear":
        for channel in range(4):
            plan = add_burst_plan(channel, (looks + 9) * sym,
                                  [Burst(5 * sym, codes[code_of(channel)], looks + 3,
                                         300.0 * channel, 14.0)], thresh=60)
            # channel 0: between halves, 1: on an even half with SIDX running on
            # (an odd index), 2: on an even half, 3: two clears in mid-list
            at = {0: 3 * sym, 1: 3 * sym + 1, 2: 3 * sym + 11, 3: 2 * sym + 51}[channel]
            if channel == 0:
                assert (plan.sidx0 + at) % 2 == 0
            if channel == 1:
                assert (plan.sidx0 + at) % 2 == 1
            plan.event(at, clr=1)
            if channel == 1:
                plan.event(at, clr=1, sidx=plan.sidx0 + at)
            if channel == 3:
                plan.event(at + 3 * sym // 2, clr=1)
            plan.event(at + 1 + int(rng.integers(0, 20)))
        idle = 0.1
    elif name == "reacq":
        for channel in range(2):
            burst = Burst(sym, codes[code_of(channel)], looks + 2, 1500.0 - 1200.0 * channel, 18.0)
            later = Burst((looks + 8) * sym + 2, codes[code_of(channel)], looks + 2, -900.0, 18.0)
            plan = add_burst_plan(channel, (2 * looks + 14) * sym, [burst, later])
            plan.event((looks + 5) * sym + 2 * channel + 1, reacq=1)
            plan.event((looks + 5) * sym + 2 * channel + 3, reacq=1)
        plan = add_burst_plan(2, (looks + 10) * sym, [Burst(sym, codes[code_of(2)], looks + 8,
                                                           200.0, 18.0)])
        plan.event(4 * sym, reacq=1)
        plan.event(6 * sym + 1, reacq=1)
        idle = 0.1
    elif name == "two_bursts":
        word = codes[code_of(1)]
        first = Burst(sym // 2, word, looks + 3, 1800.0, 16.0)
        second = Burst((looks + 3) * sym + sym // 2 + 6, word, looks + 3, -1800.0, 16.0)
        plan = add_burst_plan(1, (2 * looks + 8) * sym, [first, second])
        plan.event((looks + 3) * sym + sym // 2, reacq=1)
        mode = "round_robin"
    elif name == "thresholds":
        for channel, thresh in enumerate([0, 8, 24, 40, 80, 255]):
            freq = 450.0 * channel - 1000.0
            bursts = [Burst(3 * sym, codes[code_of(channel)], 2 * looks + 4, freq, 12.0)] \
                if channel % 2 else []
            plan = add_burst_plan(channel, (2 * looks + 8) * sym, bursts, thresh=thresh)
            plan.event((looks + 3) * sym + 1, thresh=(thresh + 97) % 256)
            plan.event((looks + 3) * sym + 3, reacq=1)
        num_channels = 8
        idle = 0.1
    elif name == "reset":
        for channel in range(4):
            bursts = [Burst(sym + 2 * channel, codes[code_of(channel)], 12,
                            600.0 * channel - 1000.0, 16.0)] if channel % 2 else []
            add_burst_plan(channel, 9 * sym, bursts)
        truth.clear()
        resets = 3
        idle = 0.05
    elif name in ("events", "events_one"):
        # strong bursts under high thresholds fail their tests, and clears and
        # reacquires land on both halves, on four channels or on one every slot
        for channel in range(4) if name == "events" else [2]:
            bursts = [Burst(sym // 2 + 2 * channel, codes[code_of(channel)], 30,
                            500.0 * channel - 700.0, [16.0, 22.0, 14.0, 14.0][channel])]
            plan = add_burst_plan(channel, 24 * sym, bursts, thresh=[255, 255, 200, 120][channel])
            for beat in range(2 * sym, 24 * sym if channel >= 2 else 0):
                draw = rng.random()
                if draw < 0.002:
                    plan.event(beat, clr=1)
                elif draw < 0.006:
                    plan.event(beat, reacq=1)
        truth.clear()
        idle = 0.05
        mode = "random" if name == "events" else "round_robin"
    elif name == "wrap":
        # one channel on every slot past the sample index wrap, burst across it
        wrap = (1 << cfg.sidx_w) // sym
        add_burst_plan(0, (wrap + looks) * sym, [Burst((wrap - 4) * sym + 64, codes[code_of(0)],
                                                       looks + 4, -1100.0, 16.0)])
        mode = "round_robin"
    elif name == "codes":
        num_channels = 8
        for channel in range(8):
            code = (5 * channel + 3) % cfg.codes
            burst = Burst(sym + 2 * channel, codes[code], looks + 4, 250.0 * channel - 900.0, 16.0)
            mf = synthesize(rng, (looks + 8) * sym, [burst], NOISE_LSB)
            plan = Plan(channel, mf, code, 40)
            plans.append(plan)
            truth.append((channel, sym + 2 * channel, aligned_phase(cfg, sym + 2 * channel),
                          round((250.0 * channel - 900.0) / 75.0), 16.0))
            if channel == 7:
                plan.event((looks + 2) * sym, clr=1, code=(code + 1) % cfg.codes)
        idle = 0.2
    else:
        raise SystemExit(f"unknown scenario {name}")
    return plans, truth, mode, idle, num_channels, resets


def add_resets(rng, cfg, slots, resets):
    """Marks resets with idle -1. Each channel's next beat then clears it,
    with SIDX counted again from 0."""
    slots = [list(slot) for slot in slots]
    points = set(int(p) for p in rng.integers(len(slots) // 4, len(slots), resets))
    pending = set()
    offset = {}
    for number, slot in enumerate(slots):
        if number in points:
            slot[0] = -1
            pending = set(range(1 << cfg.defines["MTK_CH_W"]))
        channel = ref.tag_get(cfg, slot[1], "MTK_TAG_CH")
        sidx = ref.tag_get(cfg, slot[1], "MTK_TAG_SIDX")
        if ref.tag_get(cfg, slot[1], "MTK_TAG_CLR"):
            offset[channel] = 0
            pending.discard(channel)
        if channel in pending:
            pending.discard(channel)
            offset[channel] = sidx
            slot[1] = ref.tag_set(cfg, slot[1], "MTK_TAG_CLR", 1)
        slot[1] = ref.tag_set(cfg, slot[1], "MTK_TAG_SIDX",
                              (sidx - offset.get(channel, 0)) % (1 << cfg.sidx_w))
    return [tuple(slot) for slot in slots]


# ============================================================================
# Output
# ============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    cfg = ref.Config()
    codes = ref.read_code_table(CODE_FILE)[:cfg.codes]
    rng = np.random.default_rng(args.seed)
    plans, truth, mode, idle, num_channels, resets = scenario(args.scenario, rng, cfg, codes)
    slots = add_resets(rng, cfg, schedule(rng, plans, cfg, mode, idle), resets)
    model = ref.SearchModel(cfg, codes)
    os.makedirs(args.out, exist_ok=True)

    tag_digits = (cfg.tag_w + 3) // 4
    row_digits = (cfg.row_w + 3) // 4
    counts = {"beats": 0, "known": 0, "detections": 0}
    channel_beats = {}
    with open(os.path.join(args.out, "codes.hex"), "w") as handle:
        for word in codes:
            handle.write(f"{word:016X}\n")
    with open(os.path.join(args.out, "beats.txt"), "w") as beats_file, \
            open(os.path.join(args.out, "expect.txt"), "w") as expect_file, \
            open(os.path.join(args.out, "detections.txt"), "w") as det_file:
        for number, (waiting, tag, mf_i, mf_q) in enumerate(slots):
            beats_file.write(f"{waiting} {tag:0{tag_digits}X} {mf_i & 0xFFFF:04X} "
                             f"{mf_q & 0xFFFF:04X}\n")
            if waiting < 0:
                model.reset()
            result = model.step(tag, mf_i, mf_q)
            local = channel_beats.get(result["channel"], 0)
            channel_beats[result["channel"]] = local + 1
            det = result["det"]
            fields = [det["phase"], det["bin"], det["sum"], det["looks"], det["floor"]] \
                if det else [0, 0, 0, 0, 0]
            bins = result["bins"] or []
            words = [result["channel"], result["half"], int(result["known"]),
                     result["energy"] if result["known"] else 0, result["searching"],
                     int(det is not None)] + fields
            line = " ".join(str(w) for w in words) + f" {result['row']:0{row_digits}X} {len(bins)}"
            line += "".join(f" {k} {p}" for k, p in bins)
            expect_file.write(line + "\n")
            counts["beats"] += 1
            counts["known"] += int(result["known"])
            if det:
                counts["detections"] += 1
                det_file.write(f"{number} {result['channel']} {local} " +
                               " ".join(str(f) for f in fields) + "\n")
    with open(os.path.join(args.out, "truth.txt"), "w") as handle:
        for entry in truth:
            handle.write(" ".join(str(v) for v in entry) + "\n")
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write(f"scenario {args.scenario} seed {args.seed} channels {num_channels}\n")
        for key, value in counts.items():
            handle.write(f"{key} {value}\n")
        for key in sorted(model.hits):
            handle.write(f"model: {key} {model.hits[key]}\n")
    print(f"{args.scenario}: {counts['beats']} beats, {counts['known']} complete windows, "
          f"{counts['detections']} detections")


if __name__ == "__main__":
    main()
