#!/usr/bin/env python3
# ============================================================================
# gen_stimulus.py : top-level test stimulus from named scenarios
# ============================================================================
"""Write beats.hex, config.txt, frames.txt and expect.txt for one scenario.

beats.hex    GAP TUSER TDATA per input beat (GAP idle cycles before the beat)
config.txt   BEAT ADDR DATA, an APB write made before global beat BEAT
frames.txt   CH RATE START_BEAT LEN CRC_OK INV SYNC_END_BEAT PAYLOAD_HEX
expect.txt   key value lines for the checker and the testbench

START_BEAT and SYNC_END_BEAT are channel beat counts (from 0 at the first
beat after the channel is enabled) of the beats that carry the centre of the
first preamble symbol and of the last sync symbol. CRC_OK is 1, 0 for a
deliberate CRC error, or L for a length byte above 64 (expected aborted).
Frames that the specification expects to produce no output are also listed
in expect.txt as "absent CH START_BEAT". INV in frames.txt is the polarity
sent. The header INV also depends on the carrier phase, so it is checked only
for frames listed as "inv CH START_BEAT VALUE" (zero carrier phase and offset).

The criterion in expect.txt is exact (every expected frame delivered once, as
sent), deliver (the same with CRC errors allowed), ber, acq, header (frames
may be missed, every channel delivers one at least) or false_start. Lines
"limit" bound the measured header fields (scenarios_meta.py).
reset_before_beat R asks for a reset of the block before global beat R, after
which the writes listed for beat R are made. sink_stall_cycles N with
sink_stall_beat B asks for the sink to stall N clocks from global beat B.
"""

import argparse
import math
import os
import sys

import numpy as np
from scipy.special import erfc

import airframe
import channel
import scenarios_acq
import scenarios_estimate
import scenarios_header_bounds
import scenarios_header_neighbour
import scenarios_impulse_header
import scenarios_meta
import scenarios_neighbour_probe
import scenarios_reacq

SLOT_CYCLES = 16
BURST_BEATS = 128
CFG_RESET = 0x00813C00
REG_CHANNEL_BASE = 0x1000
REG_CHANNEL_STRIDE = 32
REG_CFG = 0x00
REG_CMD = 0x04
CFG_ENABLE = 0x1
CFG_CRC_DROP = 0x8
BER_MARGIN_DB = 1.0
ACQ_TARGET = 0.99
FALSE_START_LIMIT = 1.0          # per channel per 100,000 noise symbols
RECEIVER_DELAY_SYMBOLS = 4.5


def q_function(x):
    return 0.5 * erfc(x / math.sqrt(2.0))


def bpsk_ber(ebn0_db):
    return q_function(math.sqrt(2.0 * 10.0 ** (ebn0_db / 10.0)))


def channel_address(ch, register):
    return REG_CHANNEL_BASE + REG_CHANNEL_STRIDE * ch + register


def cfg_word(rate, sq_level=None, crc_drop=False, enable=True):
    word = CFG_RESET | (rate << 1) | (CFG_ENABLE if enable else 0)
    if sq_level is not None:
        word = (word & ~0xFF00) | ((sq_level & 0xFF) << 8)
    return word | (CFG_CRC_DROP if crc_drop else 0)


# ----------------------------------------------------------------------------
# Channel plans
# ----------------------------------------------------------------------------

# Idle gaps are at most 30 or at least 160 symbols where the squelch stays
# open between bursts. A search that starts at the end of a frame then either
# finds the next sync word or times out before the next preamble, so only the
# acquisition scenarios, whose gaps are random, meet the search timeout.
class Frame:
    def __init__(self, payload, rate=0, gap=160, level=-20.0, freq=0.0, ppm=0.0,
                 crc_error=False, length=None, inverted=False, absent=False, phase=None):
        self.payload = bytes(payload)
        self.rate = rate
        self.gap = gap                  # idle symbols before the frame
        self.level = level
        self.freq = freq
        self.ppm = ppm
        self.crc_error = crc_error
        self.length = len(self.payload) if length is None else length
        self.inverted = inverted
        self.absent = absent
        self.phase = phase              # carrier phase, random when None
        self.impulses = []              # (symbol offset, samples, level dBFS[, shape])
        self.phase_steps = []           # (symbol, radians, symbols to turn)
        self.writes = []                # (symbol offset, register, data)
        self.clip = None                # expected header CLIP, None if free
        self.cut = None                 # symbols sent, all when None


class Plan:
    def __init__(self, rate=0, noise=0.0, sq_level=None, crc_drop=False):
        self.rate = rate
        self.noise = noise              # complex AWGN power, LSB^2
        self.sq_level = sq_level
        self.crc_drop = crc_drop
        self.frames = []
        self.tail = 40                  # idle symbols after the last frame
        self.adjacent = None
        self.fill = None                # "saturated" for full-scale random beats


def random_payload(rng, length):
    return rng.integers(0, 256, length, dtype=np.uint8).tobytes()


def ebn0_noise(level, rate, ebn0):
    return channel.noise_power(level, channel.BAUD[rate], ebn0)


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------

def clean_frames(rng, plan, count, lengths, lead=(10, 60)):
    for index in range(count):
        length = lengths[index] if index < len(lengths) else int(rng.integers(0, 65))
        # Gaps exceed the 128-symbol search that the tail of a burst can start,
        # so the next preamble never meets a search timeout.
        gap = int(rng.integers(*lead)) if index == 0 else 160
        plan.frames.append(Frame(random_payload(rng, length), rate=plan.rate, gap=gap,
                                 level=float(rng.uniform(-30, -15))))


def sc_smoke(rng, args):
    plans = {}
    for ch in range(4):
        plan = Plan()
        clean_frames(rng, plan, 2, [0, 64] if ch == 0 else [])
        plans[ch] = plan
    return dict(plans=plans, criterion="exact")


def sc_clean_all128(rng, args):
    plans = {}
    for ch in range(128):
        plan = Plan()
        clean_frames(rng, plan, 1, [int(rng.integers(0, 17))])
        plans[ch] = plan
    return dict(plans=plans, criterion="exact")


def sc_burst_all128(rng, args):
    result = sc_clean_all128(rng, args)
    result["timing"] = "burst"
    return result


def awgn_plans(rng, ebn0, offsets, channels=16, frames=16, length=64):
    plans = {}
    for ch in range(channels):
        level = float(rng.uniform(-35, -20))
        plan = Plan(noise=ebn0_noise(level, 0, ebn0))
        for index in range(frames):
            freq, ppm = offsets(index, ch)
            plan.frames.append(Frame(random_payload(rng, length), gap=int(rng.integers(20, 31)),
                                     level=level, freq=freq, ppm=ppm))
        plans[ch] = plan
    return plans


def sc_awgn(ebn0, extremes):
    def build(rng, args):
        if extremes:
            corners = [(2400.0, 100.0), (2400.0, -100.0), (-2400.0, 100.0), (-2400.0, -100.0)]
            offsets = lambda index, ch: corners[(index + ch) % 4]
        else:
            offsets = lambda index, ch: (0.0, 0.0)
        plans = awgn_plans(rng, ebn0, offsets)
        return dict(plans=plans, criterion="ber", ebn0=ebn0)
    return build


def sc_inverted(rng, args):
    # The carrier phase is zero, so a receiver whose loops start from zero
    # resolves the polarity as sent and the header INV is known.
    plans = {}
    for ch in range(4):
        plan = Plan()
        clean_frames(rng, plan, 3, [])
        for index, frame in enumerate(plan.frames):
            frame.inverted = (index + ch) % 2 == 0
            frame.phase = 0.0
        plans[ch] = plan
    return dict(plans=plans, criterion="exact")


def sc_b2b_opposite(rng, args):
    level = -25.0
    plan = Plan(noise=ebn0_noise(level, 0, 15.0))
    for index in range(6):
        freq = 2400.0 if index % 2 == 0 else -2400.0
        plan.frames.append(Frame(random_payload(rng, 16), gap=24 if index else 40,
                                 level=level, freq=freq))
    return dict(plans={3: plan}, criterion="exact")


def sc_rate_change(rng, args):
    # One channel per case, written in the preamble, sync word and payload.
    # A change pending at sync found starts no frame (section 9.2), so only
    # the frame whose payload carries the write is delivered at the old rate.
    plans = {}
    cases = [("preamble", 16, 0, 1), ("sync", 40, 1, 2), ("payload", 80, 2, 0)]
    for ch, (name, offset, old, new) in enumerate(cases):
        plan = Plan(rate=old)
        plan.frames.append(Frame(random_payload(rng, 8), rate=old, gap=20))
        changed = Frame(random_payload(rng, 8), rate=old, gap=300, absent=name != "payload")
        changed.writes.append((offset, REG_CFG, cfg_word(new)))
        plan.frames.append(changed)
        plan.frames.append(Frame(random_payload(rng, 8), rate=new, gap=300))
        plan.frames.append(Frame(random_payload(rng, 8), rate=new, gap=160))
        plans[ch] = plan
    return dict(plans=plans, criterion="exact")


def sc_sync_all128(rng, args):
    plans = {}
    for ch in range(128):
        plan = Plan()
        frame = Frame(random_payload(rng, 64), gap=30, level=float(rng.uniform(-30, -15)))
        plan.frames.append(frame)
        plans[ch] = plan
    return dict(plans=plans, criterion="exact", sink_stall=3000)


def sc_impulse_preamble(rng, args):
    plans = {}
    for ch in range(4):
        level = -25.0
        plan = Plan(noise=ebn0_noise(level, 0, 15.0))
        for index in range(3):
            frame = Frame(random_payload(rng, 16), gap=30, level=level)
            frame.impulses.append((int(rng.integers(4, 20)), 3, 6.0))
            frame.clip = 0
            plan.frames.append(frame)
        plans[ch] = plan
    return dict(plans=plans, criterion="exact")


def sc_impulse_payload(rng, args):
    # The impulse covers a whole symbol, so the 4-sps sample that carries the
    # symbol strobe sees it, and the header must show CLIP.
    plans = {}
    for ch in range(4):
        level = -25.0
        plan = Plan(noise=ebn0_noise(level, 0, 15.0))
        for index in range(2):
            frame = Frame(random_payload(rng, 16), gap=30, level=level)
            frame.impulses.append((int(rng.integers(70, 150)), 4, 6.0))
            plan.frames.append(frame)
        plans[ch] = plan
    return dict(plans=plans, criterion="deliver")


def sc_amp_range(rng, args):
    plans = {}
    for ch, level in enumerate([-50.0, -40.0, -30.0, -20.0, -10.0]):
        plan = Plan(noise=ebn0_noise(level, 0, 15.0))
        for index in range(2):
            plan.frames.append(Frame(random_payload(rng, 16), gap=30, level=level))
        plans[ch] = plan
    return dict(plans=plans, criterion="exact")


def sc_noise_only(noise_dbfs, sq_level):
    def build(rng, args):
        plans = {}
        for ch in range(2):
            plan = Plan(noise=channel.dbfs_power(noise_dbfs), sq_level=sq_level)
            plan.tail = 100000
            plans[ch] = plan
        return dict(plans=plans, criterion="false_start")
    return build


def isolation_plan(rng):
    level = -25.0
    plan = Plan(noise=ebn0_noise(level, 0, 12.0))
    for index in range(2):
        plan.frames.append(Frame(random_payload(rng, 8), gap=30, level=level,
                                 freq=[1200.0, -2000.0][index], ppm=[50.0, -80.0][index]))
    return plan


def sc_isolation(others):
    def build(rng, args):
        channel_rng = np.random.default_rng([args.seed, 5])
        plans = {5: isolation_plan(channel_rng)}
        if others != "alone":
            for ch in range(128):
                if ch == 5:
                    continue
                plan = Plan()
                if others == "saturated":
                    plan.fill = "saturated"
                elif others == "noise":
                    plan.noise = channel.dbfs_power(-30.0)
                plans[ch] = plan
        return dict(plans=plans, criterion="exact", compare_channel=5)
    return build


def sc_clear_midframe(rng, args):
    plans = {}
    for ch in range(2):
        plan = Plan()
        plan.frames.append(Frame(random_payload(rng, 16), gap=20))
        cleared = Frame(random_payload(rng, 32), gap=160, absent=True)
        cleared.writes.append((70 + 40 * ch, REG_CMD, 1))
        plan.frames.append(cleared)
        plan.frames.append(Frame(random_payload(rng, 16), gap=160))
        plans[ch] = plan
    counters = [("ABT_CNT", ch, 1) for ch in plans]
    return dict(plans=plans, criterion="exact", counters=counters)


def sc_crc_error(rng, args):
    plans = {}
    for ch, drop in [(0, False), (1, True)]:
        plan = Plan(crc_drop=drop)
        for index in range(4):
            plan.frames.append(Frame(random_payload(rng, 12), gap=160 if index else 20,
                                     crc_error=index % 2 == 1, absent=drop and index % 2 == 1))
        plans[ch] = plan
    counters = [("CRC_CNT", 0, 2), ("CRC_CNT", 1, 2)]
    return dict(plans=plans, criterion="exact", counters=counters)


def sc_bad_length(rng, args):
    plan = Plan()
    for index, length in enumerate([8, 65, 12, 255, 4]):
        payload = random_payload(rng, min(length, 16))
        plan.frames.append(Frame(payload, gap=160 if index else 20, length=length,
                                 absent=length > airframe.MAX_LENGTH))
    return dict(plans={0: plan}, criterion="exact", counters=[("ABT_CNT", 0, 2)])


def sc_reset_midtraffic(rng, args):
    plans = {}
    for ch in range(4):
        plan = Plan()
        for index in range(4):
            plan.frames.append(Frame(random_payload(rng, 16), gap=160 if index else 20 + 10 * ch))
        plans[ch] = plan
    return dict(plans=plans, criterion="exact", reset_frame=1)


SCENARIOS = {
    "smoke": sc_smoke,
    "clean_all128": sc_clean_all128,
    "burst_all128_40": sc_burst_all128,
    "inverted": sc_inverted,
    "b2b_opposite": sc_b2b_opposite,
    "rate_change": sc_rate_change,
    "sync_all128": sc_sync_all128,
    "impulse_preamble": sc_impulse_preamble,
    "impulse_payload": sc_impulse_payload,
    "amp_range": sc_amp_range,
    "noise_only": sc_noise_only(-40.0, 50),
    "noise_only_sq_reset": sc_noise_only(-70.0, None),
    "isolation_A": sc_isolation("idle"),
    "isolation_B": sc_isolation("saturated"),
    "isolation_C": sc_isolation("noise"),
    "isolation_b2b": sc_isolation("alone"),
    "clear_midframe": sc_clear_midframe,
    "crc_error": sc_crc_error,
    "bad_length": sc_bad_length,
    "reset_midtraffic": sc_reset_midtraffic,
}
for _x in (4, 6, 7, 8, 10):
    SCENARIOS["awgn_ebn0_%d" % _x] = sc_awgn(float(_x), False)
    SCENARIOS["offset_awgn_ebn0_%d" % _x] = sc_awgn(float(_x), True)
SCENARIOS.update(scenarios_acq.scenarios(sys.modules[__name__]))
SCENARIOS.update(scenarios_estimate.scenarios(sys.modules[__name__]))
SCENARIOS.update(scenarios_header_bounds.scenarios(sys.modules[__name__]))
SCENARIOS.update(scenarios_header_neighbour.scenarios(sys.modules[__name__]))
SCENARIOS.update(scenarios_impulse_header.scenarios(sys.modules[__name__]))
SCENARIOS.update(scenarios_meta.scenarios(sys.modules[__name__]))
SCENARIOS.update(scenarios_neighbour_probe.scenarios(sys.modules[__name__]))
SCENARIOS.update(scenarios_reacq.scenarios(sys.modules[__name__]))


# ----------------------------------------------------------------------------
# Layout and synthesis
# ----------------------------------------------------------------------------

def symbol_samples(rate):
    return channel.SAMPLE_RATE / channel.BAUD[rate]


def layout(plan, rng):
    position = 0.0
    placed = []
    for frame in plan.frames:
        baud = channel.BAUD[frame.rate]
        period = channel.samples_per_symbol(baud, frame.ppm)
        position += frame.gap * symbol_samples(frame.rate)
        symbols = airframe.frame_symbols(frame.payload, frame.crc_error, frame.length,
                                         frame.inverted)[:frame.cut]
        start = position + channel.PULSE_SPAN * period
        phase = rng.uniform(0, 2 * np.pi)
        burst = channel.Burst(symbols, baud, start, frame.level, frame.freq, frame.ppm,
                              phase if frame.phase is None else frame.phase)
        burst.phase_steps = frame.phase_steps
        placed.append((frame, burst))
        position = burst.end()
    position += plan.tail * symbol_samples(plan.rate)
    return placed, int(math.ceil(position))


def expected_clip(clipped, burst, rate):
    spb = symbol_samples(rate)
    sync_end = burst.centre(airframe.SYNC_END_SYMBOL)
    end = burst.centre(len(burst.symbols) - 1)
    hits = np.flatnonzero(clipped)
    inner = (hits >= sync_end + 5.5 * spb) & (hits <= end + 3.5 * spb)
    outer = (hits >= sync_end + 3.5 * spb) & (hits <= end + 5.5 * spb)
    if inner.any():
        return 1
    return None if outer.any() else 0


def build(name, seed, timing=None):
    rng = np.random.default_rng([seed, 0])
    args = argparse.Namespace(seed=seed)
    scenario = SCENARIOS[name](rng, args)
    plans = scenario["plans"]
    timing = timing or scenario.get("timing", "steady")
    chans = sorted(plans)
    count = len(chans)

    placements = {}
    length = 0
    for ch in chans:
        placements[ch], used = layout(plans[ch], np.random.default_rng([seed, ch, 1]))
        length = max(length, used)

    # A fixed length keeps each channel's noise the same whichever channels
    # run beside it, so one channel of a long run can be rerun alone.
    fixed = scenario.get("beats_per_channel")
    if fixed is not None:
        if length > fixed:
            raise SystemExit("%s: %d beats per channel needed, %d fixed" % (name, length, fixed))
        length = fixed

    samples = {}
    records = []
    writes = [(0, channel_address(ch, REG_CFG),
               cfg_word(plans[ch].rate, plans[ch].sq_level, plans[ch].crc_drop)) for ch in chans]
    for rank, ch in enumerate(chans):
        plan = plans[ch]
        noise_rng = np.random.default_rng([seed, ch, 2])
        impulses = []
        for frame, burst in placements[ch]:
            for offset, *shape in frame.impulses:
                impulses.append((int(round(burst.centre(offset))), *shape))
        i, q, clipped = channel.synthesize(length, [b for _, b in placements[ch]], noise_rng,
                                           plan.noise, impulses, plan.adjacent)
        if plan.fill == "saturated":
            i = np.where(noise_rng.integers(0, 2, length) == 1, 2047, -2048)
            q = np.where(noise_rng.integers(0, 2, length) == 1, 2047, -2048)
        samples[ch] = (i, q)
        for frame, burst in placements[ch]:
            crc_ok = "L" if frame.length > airframe.MAX_LENGTH else ("0" if frame.crc_error else "1")
            clip = frame.clip if frame.clip is not None else expected_clip(clipped, burst, frame.rate)
            records.append(dict(
                ch=ch, rate=frame.rate, start=int(round(burst.centre(0))),
                length=frame.length, crc_ok=crc_ok, inv=int(frame.inverted),
                sync_end=int(round(burst.centre(airframe.SYNC_END_SYMBOL))),
                end=int(round(burst.centre(len(burst.symbols) - 1))),
                payload=frame.payload, absent=frame.absent or crc_ok == "L", clip=clip,
                inv_known=frame.phase == 0.0 and frame.freq == 0.0, frame=frame))
            for offset, register, data in frame.writes:
                beat = int(round(burst.centre(offset)))
                writes.append((beat * count + rank, channel_address(ch, register), data))

    reset_beat = None
    if "reset_frame" in scenario:
        frame, burst = placements[chans[0]][scenario["reset_frame"]]
        reset_beat = int(round(burst.centre(airframe.SYNC_END_SYMBOL + 30))) * count
        writes += [(reset_beat, channel_address(ch, REG_CFG),
                    cfg_word(plans[ch].rate, plans[ch].sq_level, plans[ch].crc_drop))
                   for ch in chans]
        for record in records:
            rank = chans.index(record["ch"])
            first = -(-(reset_beat - rank) // count)
            spb = symbol_samples(record["rate"])
            pulse = channel.PULSE_SPAN * spb
            if record["end"] + 14 * spb < first:
                continue
            if record["start"] - pulse >= first:
                for key in ("start", "sync_end", "end"):
                    record[key] -= first
            else:
                record["absent"] = True

    writes.sort(key=lambda w: w[0])
    return dict(scenario=scenario, name=name, seed=seed, timing=timing, chans=chans,
                samples=samples, length=length, records=records, writes=writes,
                reset_beat=reset_beat, plans=plans)


# ----------------------------------------------------------------------------
# Files
# ----------------------------------------------------------------------------

def write_beats(path, built):
    chans = built["chans"]
    count = len(chans)
    length = built["length"]
    total = count * length
    i = np.stack([built["samples"][ch][0] for ch in chans], axis=1).reshape(-1)
    q = np.stack([built["samples"][ch][1] for ch in chans], axis=1).reshape(-1)
    data = (i & 0xFFF) | ((q & 0xFFF) << 16)
    user = np.tile(np.array(chans), length)
    if built["timing"] == "burst":
        gap = np.zeros(total, dtype=int)
        gap[BURST_BEATS::BURST_BEATS] = BURST_BEATS * SLOT_CYCLES - BURST_BEATS
    else:
        gap = np.full(total, SLOT_CYCLES - 1)
    with open(path, "w") as out:
        out.write("".join("%d %02x %08x\n" % row for row in zip(gap.tolist(), user.tolist(),
                                                               data.tolist())))
    return total


def write_files(out_dir, built):
    os.makedirs(out_dir, exist_ok=True)
    total = write_beats(os.path.join(out_dir, "beats.hex"), built)
    scenario = built["scenario"]
    records = built["records"]

    with open(os.path.join(out_dir, "config.txt"), "w") as out:
        for beat, addr, data in built["writes"]:
            out.write("%d %04x %08x\n" % (beat, addr, data))

    with open(os.path.join(out_dir, "frames.txt"), "w") as out:
        for r in records:
            out.write("%d %d %d %d %s %d %d %s\n" % (
                r["ch"], r["rate"], r["start"], r["length"], r["crc_ok"], r["inv"],
                r["sync_end"], r["payload"].hex() or "-"))

    criterion = scenario["criterion"]
    stall = scenario.get("sink_stall", 0)
    lines = [
        ("scenario", built["name"]),
        ("seed", built["seed"]),
        ("criterion", criterion),
        ("timing", built["timing"]),
        ("channels", ",".join(str(ch) for ch in built["chans"])),
        ("beats", total),
        ("beats_per_channel", built["length"]),
        ("cycles_nominal", total * SLOT_CYCLES),
        ("timeout_cycles", 2 * total * SLOT_CYCLES + 200000 + stall),
        ("frames_sent", len(records)),
        ("frames_expected", sum(1 for r in records if not r["absent"])),
        ("frames_per_channel", ",".join(
            "%d:%d" % (ch, sum(1 for r in records if r["ch"] == ch and not r["absent"]))
            for ch in built["chans"])),
        ("deliver_all", 1 if criterion in ("exact", "deliver") else 0),
        ("timestamp_window_symbols", "%.1f %.1f" % (RECEIVER_DELAY_SYMBOLS - 1,
                                                    RECEIVER_DELAY_SYMBOLS + 1)),
    ]
    if criterion == "ber":
        ebn0 = scenario["ebn0"]
        lines += [("ebn0_db", ebn0), ("ber_theory", "%.4e" % bpsk_ber(ebn0)),
                  ("ber_limit", "%.4e" % bpsk_ber(ebn0 - BER_MARGIN_DB))]
    if criterion in ("acq", "ber"):
        lines.append(("acq_target", ACQ_TARGET))
    if criterion == "false_start":
        lines.append(("false_start_limit", FALSE_START_LIMIT))
        lines.append(("noise_symbols", ",".join(
            "%d:%d" % (ch, built["length"] // int(symbol_samples(built["plans"][ch].rate)))
            for ch in built["chans"])))
    if "compare_channel" in scenario:
        lines.append(("compare_channel", scenario["compare_channel"]))
    if stall:
        first = min(r["sync_end"] for r in records)
        lines.append(("sink_stall_cycles", stall))
        lines.append(("sink_stall_beat", (first + 20) * len(built["chans"])))
    if built["reset_beat"] is not None:
        lines.append(("reset_before_beat", built["reset_beat"]))
    for name, ch, value in scenario.get("counters", []):
        lines.append(("counter", "%s %d %d" % (name, ch, value)))
    if isinstance(scenario.get("slips"), dict):
        lines.append(("slips", ",".join("%d:%d" % item for item in sorted(scenario["slips"].items()))))
    elif "slips" in scenario:
        lines.append(("slips", scenario["slips"]))
    for r in records:
        if r["absent"]:
            lines.append(("absent", "%d %d" % (r["ch"], r["start"])))
            continue
        if r["clip"] is not None:
            lines.append(("clip", "%d %d %d" % (r["ch"], r["start"], r["clip"])))
        if r["inv_known"]:
            lines.append(("inv", "%d %d %d" % (r["ch"], r["start"], r["inv"])))
    lines += scenarios_meta.header_lines(built)
    with open(os.path.join(out_dir, "expect.txt"), "w") as out:
        for key, value in lines:
            out.write("%s %s\n" % (key, value))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--scenario", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--timing", choices=["steady", "burst"])
    args = parser.parse_args()
    built = build(args.scenario, args.seed, args.timing)
    write_files(args.out, built)
    print("%s seed %d: %d channels, %d beats, %d frames" % (
        args.scenario, args.seed, len(built["chans"]), len(built["chans"]) * built["length"],
        len(built["records"])))


if __name__ == "__main__":
    main()
