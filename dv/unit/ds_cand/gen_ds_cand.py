#!/usr/bin/env python3
# ============================================================================
# gen_ds_cand.py : stimulus and integer model of the candidate unit
# ============================================================================
"""Writes the per-cycle inputs of mtk_ds_cand and, per beat, the row that the
unit must write and its outputs, from an integer model of the code search
(candidates, floor, detection and replacement)."""

import argparse
import os
import random
import re

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(
    os.path.abspath(__file__)))))


def read_defines():
    values = {}
    with open(os.path.join(ROOT, "rtl", "mtk_ds_defs.vh")) as handle:
        for line in handle:
            match = re.match(r"`define\s+MTK_DS_(\w+)\s+(\S+)", line)
            if match:
                text = match.group(2)
                if ":" in text:
                    high, low = text.split(":")
                    values[match.group(1)] = (int(high), int(low))
                elif "'" in text:
                    base, digits = text.split("'")[1][0], text.split("'")[1][1:]
                    radix = {"d": 10, "h": 16, "b": 2}[base.lower()]
                    values[match.group(1)] = int(digits.replace("_", ""), radix)
                else:
                    values[match.group(1)] = int(text)
    return values


D = read_defines()
CANDS = D["CANDS"]
M = D["LOOKS"]
HANDOFF = D["HANDOFF_LOOKS"]
ENTRY_SHIFT = D["ENTRY_SHIFT"]
F = D["FLOOR_FRAC"]
L = D["FLOOR_LEAK"]
TF = D["THRESH_FRAC"]
SUM_MAX = (1 << D["SUM_W"]) - 1
FLOOR_MASK = (1 << D["FLOOR_W"]) - 1
BIN_MAX = D["BIN_MAX"]
SLOT = 16
TAG_CH = (6, 0)
TAG_SIDX = (54, 39)
TAG_CLR = 63
TAG_REACQ = 66
TAG_THRESH = D["TAG_THRESH"]


# ----------------------------------------------------------------------------
# Integer model
# ----------------------------------------------------------------------------
def new_state():
    return {"searching": 1, "half_open": 0, "floor_ok": 0, "fill": 0,
            "floor": 0, "even_p": 0, "even_k": 0, "cands": [None] * CANDS}


def average_below(a, b):
    return a["sum"] * b["looks"] < b["sum"] * a["looks"]


def beat(state, j, clear, reacq, thresh, energy, bins):
    """One beat; bins maps the kept bins k of the half to P. Returns the
    state after the beat and the detection (or None)."""
    if clear:
        state = new_state()
    else:
        state = dict(state)
        state["cands"] = [None if c is None else dict(c)
                          for c in state["cands"]]
        if reacq:
            state["fill"] = 0
    odd_j = j & 1
    t = ((j - 1) // 2 if odd_j else (j - 2) // 2) % (1 << 15)
    phase = t % 128
    detection = None
    if odd_j:
        complete = state["fill"] == 127
        evaluated = state["searching"] and complete and not clear and \
            not reacq
        if complete and not clear:
            gauge = (energy << (2 + F)) >> D["POWER_SHIFT"]
            if state["floor_ok"]:
                state["floor"] = (state["floor"] +
                                  ((gauge - state["floor"]) >> L)) & FLOOR_MASK
            else:
                state["floor"] = gauge
            state["floor_ok"] = 1
        for cand in state["cands"]:
            if cand is not None:
                cand["even"] = 0
        state["even_p"] = state["even_k"] = 0
        if evaluated:
            best = max(bins.items(), key=lambda item: (item[1], -item[0]))
            state["even_k"], state["even_p"] = best
            for cand in state["cands"]:
                if cand is not None and cand["phase"] == phase:
                    cand["even"] = max([p for k, p in bins.items()
                                        if abs(k - cand["bin"]) <= 1] + [0])
        state["half_open"] = int(evaluated)
    else:
        state["fill"] = min(state["fill"] + 1, 127)
        evaluated = state["half_open"] and not clear and not reacq
        even_p, even_k = state["even_p"], state["even_k"]
        evens = [0 if c is None else c["even"] for c in state["cands"]]
        for cand in state["cands"]:
            if cand is not None:
                cand["even"] = 0
        state["even_p"] = state["even_k"] = 0
        state["half_open"] = 0
        if evaluated:
            odd_k, odd_p = max(bins.items(),
                               key=lambda item: (item[1], -item[0]))
            if (even_p, -even_k) > (odd_p, -odd_k):
                best_p, best_k = even_p, even_k
            else:
                best_p, best_k = odd_p, odd_k
            passed = False
            for index, cand in enumerate(state["cands"]):
                if cand is None or cand["phase"] != phase:
                    continue
                look = max([p for k, p in bins.items()
                            if abs(k - cand["bin"]) <= 1] + [evens[index]])
                cand["sum"] = min(cand["sum"] + look, SUM_MAX)
                cand["looks"] += 1
                if cand["looks"] == M:
                    if cand["sum"] << (F + TF) >= thresh * M * state["floor"]:
                        passed = True
                    else:
                        state["cands"][index] = None
            if passed:
                strongest = None
                for cand in state["cands"]:
                    if cand is None or cand["looks"] < HANDOFF:
                        continue
                    if cand["sum"] << (F + TF) < \
                            thresh * cand["looks"] * state["floor"]:
                        continue
                    if strongest is None or average_below(strongest, cand):
                        strongest = cand
                detection = dict(strongest, floor=state["floor"])
                state["searching"] = 0
            else:
                blocked = any(c is not None and
                              (c["phase"] - phase) % 128 in (0, 1, 127) and
                              abs(c["bin"] - best_k) <= 1
                              for c in state["cands"])
                if not blocked:
                    free = [i for i, c in enumerate(state["cands"])
                            if c is None]
                    if free:
                        weak = free[0]
                    else:
                        weak = 0
                        for i in range(1, CANDS):
                            if average_below(state["cands"][i],
                                             state["cands"][weak]):
                                weak = i
                    victim = state["cands"][weak]
                    if victim is None or best_p * victim["looks"] > \
                            victim["sum"] << ENTRY_SHIFT:
                        state["cands"][weak] = {
                            "phase": phase, "bin": best_k, "sum": best_p,
                            "looks": 1, "even": 0}
    if clear or reacq:
        state["cands"] = [None] * CANDS
        state["searching"] = 1
    return state, detection


def put(word, field, value, base=0):
    high, low = D[field] if isinstance(D[field], tuple) else (D[field], D[field])
    width = high - low + 1
    assert 0 <= value < (1 << width), (field, value)
    return word | value << (base + low)


def pack_row(state):
    row = put(0, "ROW_SEARCHING", state["searching"])
    row = put(row, "ROW_HALF_OPEN", state["half_open"])
    row = put(row, "ROW_FLOOR_OK", state["floor_ok"])
    row = put(row, "ROW_FILL", state["fill"])
    row = put(row, "ROW_FLOOR", state["floor"])
    row = put(row, "ROW_EVEN_P", state["even_p"])
    row = put(row, "ROW_EVEN_K", state["even_k"] & 0x7F)
    for index, cand in enumerate(state["cands"]):
        if cand is None:
            continue
        base = D["ROW_CAND_LSB"] + index * D["CAND_W"]
        row = put(row, "CAND_PHASE", cand["phase"], base)
        row = put(row, "CAND_BIN", cand["bin"] & 0x7F, base)
        row = put(row, "CAND_SUM", cand["sum"], base)
        row = put(row, "CAND_LOOKS", cand["looks"], base)
        row = put(row, "CAND_EVEN", cand["even"], base)
    return row


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------
class Channel:
    """Beat source of one channel: noise bins plus planted peaks."""

    def __init__(self, rng, number, start_j, noise, energy):
        self.rng = rng
        self.number = number
        self.j = start_j
        self.noise = noise
        self.energy = energy
        self.peaks = {}
        self.first = True
        self.thresh = D["THRESH_RESET"]

    def bins(self, j):
        odd_j = j & 1
        ks = [k for k in range(-BIN_MAX, BIN_MAX + 1)
              if (k & 1) == (0 if odd_j else 1)]
        t = ((j - 1) // 2 if odd_j else (j - 2) // 2) % (1 << 15)
        values = {k: self.rng.randrange(self.noise) for k in ks}
        for (phase, k), power in self.peaks.items():
            if t % 128 == phase and k in values:
                values[k] = max(values[k], power)
        return values


def tag_of(ch, j, clear, reacq, thresh):
    return ch | (j & 0xFFFF) << TAG_SIDX[1] | clear << TAG_CLR | \
        reacq << TAG_REACQ | thresh << TAG_THRESH[1]


def schedule(rng, channels, beats, gaps, events):
    """Orders the beats of the channels into slots and runs the model."""
    states = {c.number: new_state() for c in channels}
    order = []
    for step in range(beats):
        for channel in channels:
            order.append(channel)
    rng.shuffle(order) if gaps == "shuffle" else None
    records = []
    for index, channel in enumerate(order):
        clear = 1 if channel.first else 0
        reacq = 0
        action = events.get((channel.number, channel.j), None)
        if callable(action):
            action(channel)
        elif action == "clr":
            clear = 1
        elif action == "reacq":
            reacq = 1
        channel.first = False
        bins = channel.bins(channel.j)
        states[channel.number], detection = beat(
            states[channel.number], channel.j, clear, reacq, channel.thresh,
            channel.energy, bins)
        records.append((channel.number, channel.j, clear, reacq,
                        channel.thresh, channel.energy, bins,
                        dict(states[channel.number]), detection))
        channel.j = (channel.j + 1) & 0xFFFF
    return records


def write(records, folder, rng, spacing):
    cycles = {}
    time = 4
    for ch, j, clear, reacq, thresh, energy, bins, state, detection in records:
        cycles[time] = ("start", tag_of(ch, j, clear, reacq, thresh), energy)
        items = list(bins.items())
        rng.shuffle(items)
        slots = rng.sample(range(SLOT * 4), len(items))
        lanes = [[(0, 0, 0)] * 4 for _ in range(SLOT)]
        for (k, p), slot in zip(items, slots):
            lanes[slot // 4][slot % 4] = (1, k & 0x7F, p)
        for offset in range(SLOT):
            cycles.setdefault(time + 1 + offset, None)
            cycles[(time + 1 + offset, "lanes")] = lanes[offset]
        time += spacing(rng)
    last = time + 64
    with open(os.path.join(folder, "stim.txt"), "w") as handle:
        for cycle in range(last):
            start = cycles.get(cycle)
            lanes = cycles.get((cycle, "lanes"), [(0, 0, 0)] * 4)
            if start:
                head = f"1 {start[1]:x} {start[2]:x}"
            else:
                head = "0 0 0"
            valid = sum(v << i for i, (v, _, _) in enumerate(lanes))
            text = " ".join(f"{k:x}" for _, k, _ in lanes) + " " + \
                " ".join(f"{p:x}" for _, _, p in lanes)
            handle.write(f"{head} {valid:x} {text}\n")
    detections = 0
    with open(os.path.join(folder, "expect.txt"), "w") as handle:
        for ch, j, clear, reacq, thresh, energy, bins, state, det in records:
            if det:
                detections += 1
                fields = (1, det["phase"], det["bin"] & 0x7F, det["sum"],
                          det["looks"], det["floor"])
            else:
                fields = (0, 0, 0, 0, 0, 0)
            handle.write(f"{ch:x} {pack_row(state):x} {state['searching']:x} "
                         + " ".join(f"{v:x}" for v in fields) + "\n")
    return detections

# ----------------------------------------------------------------------------
# Scenarios and their hand-checked expectations
# ----------------------------------------------------------------------------
# With the reset threshold and a floor of 512 (E = 512, noise P below 64), a
# candidate passes at M looks when its sum reaches T M floor / 2^(F + 3).
NOISE = 64
ENERGY = 512
BEATS = 2 * (180 + 128 * M) + 100


def detections_of(records, channel):
    return [(j, det) for ch, j, _, _, _, _, _, _, det in records
            if ch == channel and det]


def expect(condition, text):
    if not condition:
        raise SystemExit("scenario check failed: " + text)


def single(rng):
    channel = Channel(rng, 3, 0, NOISE, ENERGY)
    channel.peaks = {(37, 5): 400}

    def check(records):
        # Fill complete at j = 252, entry at t = 165, a look every 128
        # hypotheses, so detection at the odd half of t = 165 + 128 (M - 1)
        found = detections_of(records, 3)
        expect(len(found) == 1, f"one detection, got {len(found)}")
        j, det = found[0]
        expect(j == 2 * (165 + 128 * (M - 1)) + 2 and det["phase"] == 37 and
               det["bin"] == 5 and det["sum"] == 400 * M and
               det["looks"] == M, f"detection {found}")
    return [channel], BEATS, "fixed", {}, lambda r: SLOT, check


def sidelobe(rng):
    channel = Channel(rng, 1, 0, NOISE, ENERGY)
    channel.peaks = {(20, 5): 250, (37, 5): 1000}

    def check(records):
        # The sidelobe enters at t = 148 and passes at M looks; the peak,
        # which entered at t = 165, has M - 1 looks by then, is eligible
        # and is handed off instead
        found = detections_of(records, 1)
        expect(len(found) == 1, f"one detection, got {len(found)}")
        j, det = found[0]
        expect(j == 2 * (148 + 128 * (M - 1)) + 2 and det["phase"] == 37 and
               det["sum"] == 1000 * (M - 1) and det["looks"] == M - 1,
               f"handoff {found}")
    return [channel], BEATS, "fixed", {}, lambda r: SLOT, check


def fail_and_merge(rng):
    channel = Channel(rng, 2, 0, NOISE, ENERGY)
    # A weak peak that fails its test, and a strong one whose neighbour in
    # phase and bin is never entered
    channel.peaks = {(10, -7): 150, (50, 10): 500, (51, 11): 480}
    events = {}

    def stronger(ch):
        ch.peaks[(50, 11)] = 700

    # From its second look on, the strong candidate's best bin is the odd
    # neighbour, seen in the odd half
    events[(2, 2 * 306 + 1)] = stronger

    def check(records):
        seen_weak = False
        for ch, j, _, _, _, _, _, state, det in records:
            for cand in state["cands"]:
                if cand is None:
                    continue
                expect(not (cand["phase"] == 51 and cand["bin"] == 11),
                       f"neighbour entered at j = {j}")
                if cand["phase"] == 10 and cand["bin"] == -7:
                    seen_weak = True
        expect(seen_weak, "weak peak never entered")
        found = detections_of(records, 2)
        expect(len(found) == 1, f"one detection, got {found}")
        j, det = found[0]
        # Entry at t = 178 with 500, then M - 1 looks of 700
        expect(j == 2 * (178 + 128 * (M - 1)) + 2 and det["phase"] == 50 and
               det["bin"] == 10 and det["sum"] == 500 + (M - 1) * 700,
               f"detection {found}")
        weak = [state for ch, j, _, _, _, _, _, state, _ in records
                if j == 2 * (138 + 128 * (M - 1)) + 2]
        # It fails below the threshold and, as the best bin of its hypothesis,
        # enters
        # again at once with one look
        again = [c for c in weak[0]["cands"]
                 if c is not None and (c["phase"], c["bin"]) == (10, -7)]
        expect(len(again) == 1 and again[0]["looks"] == 1 and
               again[0]["sum"] == 150,
               "weak candidate not dropped at its last look")
    return [channel], BEATS, "fixed", events, lambda r: SLOT, check


def clear_reacq(rng):
    channel = Channel(rng, 0, 0, NOISE, ENERGY)
    channel.peaks = {(37, 5): 400}
    events = {(0, 700): "reacq", (0, 901): "clr"}

    def check(records):
        for ch, j, clear, reacq, _, _, _, state, _ in records:
            if clear or reacq:
                expect(all(c is None for c in state["cands"]),
                       f"list not empty at j = {j}")
            if j == 700:
                expect(state["fill"] == 1, "REACQ at even j restarts the fill count")
            if j == 901 and clear:
                expect(state["fill"] == 0 and state["floor"] == 0,
                       "CLR at odd j restarts fill and floor")
        expect(not detections_of(records, 0), "no detection expected")
    return [channel], 1200, "fixed", events, lambda r: SLOT, check


def mixed(rng):
    channels = []
    for number in range(4):
        channel = Channel(rng, number * 5 % 8, rng.randrange(1 << 16),
                          NOISE, ENERGY + rng.randrange(-64, 64))
        channel.thresh = rng.choice([24, 32, 40, 48])
        for _ in range(rng.randrange(1, 4)):
            channel.peaks[(rng.randrange(128), rng.randrange(-34, 35))] = \
                rng.randrange(100, 2000)
        channels.append(channel)
    events = {}
    for channel in channels:
        for _ in range(3):
            where = (channel.j + rng.randrange(1000, 2400)) & 0xFFFF
            events[(channel.number, where)] = rng.choice(["clr", "reacq"])

    def check(records):
        pass
    return channels, 2600, "shuffle", events, \
        lambda r: SLOT + r.choice([0, 0, 0, 1, 3]), check


SCENARIOS = {"single": single, "sidelobe": sidelobe,
             "fail_merge": fail_and_merge, "clear_reacq": clear_reacq,
             "mixed": mixed}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)
    channels, beats, gaps, events, spacing, check = \
        SCENARIOS[args.scenario](rng)
    records = schedule(rng, channels, beats, gaps, events)
    check(records)
    detections = write(records, args.out, rng, spacing)
    print(f"{len(records)} beats, {detections} detections")


if __name__ == "__main__":
    main()
