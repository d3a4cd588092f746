#!/usr/bin/env python3
# ============================================================================
# gen_ds_stimulus.py : Mintaka-DS top-level test stimulus
# ============================================================================
"""Write the stimulus and expectations of one Mintaka-DS scenario.

beats.hex    GAP TUSER TDATA per input beat (GAP idle cycles before the beat)
config.txt   BEAT ADDR DATA, an APB write made before global beat BEAT
frames.txt   CH CODE START LEN CRC_OK INV SYNC_END PAYLOAD_HEX, one per burst
truth.json   every burst, its conditions and the bounds of its header
expect.txt   key value lines for the testbench and the checker

Beat numbers in frames.txt and truth.json are channel beat counts, from 0 at
the channel's first beat after its enable (and again after a reset). START is
the centre of chip 0 of symbol 0, SYNC_END the beat that carries the end of
chip 63 of the last sync symbol. CRC_OK is 1, 0 for a deliberate CRC error
or L for a length byte above 64.
"""

import argparse
import json
import math
import os
import sys

import numpy as np
from scipy.special import erfc

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, ".."))
import airframe       # noqa: E402
import channel        # noqa: E402
import ds_channel     # noqa: E402
import scenarios_ds   # noqa: E402

# ----------------------------------------------------------------------------
# Register map and timing
# ----------------------------------------------------------------------------
SLOT_CYCLES = 16
SYMBOL_BEATS = 256
CHIP_BEATS = 4
REG_CHANNEL_BASE = 0x1000
REG_CHANNEL_STRIDE = 32
REG_CFG = 0x00
REG_CMD = 0x04
REG_TABLE = 0x0800
TABLE_STRIDE = 8
CFG_RESET = 0x00812F00
CFG_ENABLE = 0x1
CFG_CRC_DROP = 0x8
FIFO_DEPTH = 256
NOISE_DBFS_FAST = -30.0
BAND_HZ = 12000.0

# Header bounds
TIMESTAMP_LOW = 12
TIMESTAMP_HIGH = 36
RSSI_BOUND_DB = 2.0
FREQ_BOUND_HZ = 6.0
FREQ_MIN_EBN0 = 10.0
SNR_BOUND_LONG_DB = 2.0
SNR_BOUND_SHORT_DB = 3.0
SNR_HIGH_MIN_DB = 18.0
PS_RANGE_DBFS = (-50.0, -10.0)

# Targets
BER_MARGIN_DB = 1.0
ACQ_TARGET = 0.99
FALSE_START_LIMIT = 1.0          # per channel per 100,000 noise symbol times


def q_function(x):
    return 0.5 * erfc(x / math.sqrt(2.0))


def bpsk_ber(ebn0_db):
    return q_function(math.sqrt(2.0 * 10.0 ** (ebn0_db / 10.0)))


def channel_address(ch, register):
    return REG_CHANNEL_BASE + REG_CHANNEL_STRIDE * ch + register


def cfg_word(code, enable=True, crc_drop=False, thresh=None, sync_err=None, dot_run=None):
    word = CFG_RESET | ((code & 0xF) << 4)
    word |= CFG_ENABLE if enable else 0
    word |= CFG_CRC_DROP if crc_drop else 0
    if thresh is not None:
        word = (word & ~0x0000FF00) | ((thresh & 0xFF) << 8)
    if sync_err is not None:
        word = (word & ~0x000F0000) | ((sync_err & 0xF) << 16)
    if dot_run is not None:
        word = (word & ~0x00F00000) | ((dot_run & 0xF) << 20)
    return word


def table_writes(words):
    writes = []
    for entry, word in enumerate(words):
        writes.append((REG_TABLE + TABLE_STRIDE * entry, word & 0xFFFFFFFF))
        writes.append((REG_TABLE + TABLE_STRIDE * entry + 4, (word >> 32) & 0xFFFFFFFF))
    return writes


def power_dbfs(power):
    return 10.0 * math.log10(power / channel.dbfs_power(0.0))


# ----------------------------------------------------------------------------
# Layout of one channel
# ----------------------------------------------------------------------------
def chip_period(ppm):
    return CHIP_BEATS / (1.0 + ppm * 1e-6)


def symbol_end_beat(start, ppm, symbol):
    """Beat that carries the end of chip 63 of a symbol."""
    end = start + (ds_channel.CHIPS * symbol + ds_channel.CHIPS - 1 + 0.5) * chip_period(ppm)
    return int(math.floor(end + 0.5))


def layout(plan, rng):
    """Places the bursts of a channel plan; returns the bursts and the length."""
    position = plan.lead * SYMBOL_BEATS
    placed = []
    for burst in plan.bursts:
        position += burst.gap * SYMBOL_BEATS
        bits = ds_channel.frame_bits(burst.payload, burst.crc_error, burst.length)
        if burst.inverted:
            bits = 1 - bits
        start = position + channel.PULSE_SPAN * chip_period(burst.ppm) + burst.offset
        phase = rng.uniform(0.0, 2.0 * np.pi) if burst.phase is None else burst.phase
        word = burst.word if burst.word is not None else plan.words[burst.code]
        wave = ds_channel.SpreadBurst(bits, word, start, burst.level, burst.freq, burst.ppm,
                                      phase, burst.symbols)
        placed.append((burst, wave))
        position = wave.end()
    for narrow in plan.narrowband:
        position += narrow.gap * SYMBOL_BEATS
        symbols = airframe.frame_symbols(narrow.payload)
        start = position + channel.PULSE_SPAN * 4.0
        wave = channel.Burst(symbols, channel.BAUD[0], start, narrow.level, narrow.freq, 0.0,
                             rng.uniform(0.0, 2.0 * np.pi))
        placed.append((narrow, wave))
        position = wave.end()
    position += plan.tail * SYMBOL_BEATS
    return placed, int(math.ceil(max(position, plan.length)))


def expected_clip(clipped, sync_end, crc_end):
    hits = np.flatnonzero(clipped)
    inner = (hits > sync_end + TIMESTAMP_HIGH) & (hits <= crc_end + TIMESTAMP_LOW)
    outer = (hits > sync_end + TIMESTAMP_LOW) & (hits <= crc_end + TIMESTAMP_HIGH)
    if inner.any():
        return 1
    return None if outer.any() else 0


def header_bounds(burst, plan):
    """Limits of the measured header fields for the conditions of a burst."""
    limits = {}
    ps = burst.level
    noise = plan.noise_dbfs
    pband = -300.0 if noise is None else noise + 10.0 * math.log10(BAND_HZ /
                                                                     channel.SAMPLE_RATE)
    ebn0 = math.inf if noise is None else ps - noise + 10.0 * math.log10(
        channel.SAMPLE_RATE / ds_channel.BAUD)
    if PS_RANGE_DBFS[0] <= ps <= PS_RANGE_DBFS[1] and not plan.neighbours:
        rssi = 10.0 * math.log10(10.0 ** (ps / 10.0) + 10.0 ** (pband / 10.0))
        limits["RSSI"] = (rssi, rssi - RSSI_BOUND_DB, rssi + RSSI_BOUND_DB)
        if ebn0 >= FREQ_MIN_EBN0:
            limits["FREQ"] = (burst.freq, burst.freq - FREQ_BOUND_HZ, burst.freq + FREQ_BOUND_HZ)
        if 4.0 <= ebn0 <= 20.0:
            bound = SNR_BOUND_LONG_DB if burst.length >= 16 else SNR_BOUND_SHORT_DB
            limits["SNR"] = (ebn0, ebn0 - bound, ebn0 + bound)
        elif ebn0 > 20.0:
            limits["SNR"] = (min(ebn0, 63.75), SNR_HIGH_MIN_DB, 63.75)
    return limits, ebn0


# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
def build(name, seed):
    rng = np.random.default_rng([seed, 0])
    scenario = scenarios_ds.SCENARIOS[name](rng, argparse.Namespace(seed=seed))
    plans = scenario.plans
    chans = sorted(plans)
    count = len(chans)
    words = scenarios_ds.test_codes()

    # Placement and length
    placements = {}
    length = scenario.length
    for ch in chans:
        placements[ch], used = layout(plans[ch], np.random.default_rng([seed, ch, 1]))
        length = max(length, used)

    # Configuration at beat 0: code table, then every channel
    writes = [(0, addr, data) for addr, data in table_writes(scenario.table or words)]
    writes += [(0, addr, data) for addr, data in scenario.early_writes]
    for ch in chans:
        plan = plans[ch]
        writes.append((0, channel_address(ch, REG_CFG), plan.cfg()))

    samples = {}
    records = []
    for rank, ch in enumerate(chans):
        plan = plans[ch]
        noise_rng = np.random.default_rng([seed, ch, 2])
        waves = [wave for _, wave in placements[ch]]
        impulses = []
        for burst, wave in placements[ch]:
            for symbol, *shape in getattr(burst, "impulses", []):
                at = int(round(wave.centre(symbol * ds_channel.CHIPS)))
                impulses.append((at, *shape))
        noise = 0.0 if plan.noise_dbfs is None else channel.dbfs_power(plan.noise_dbfs)
        i, q, clipped = channel.synthesize(length, waves, noise_rng, noise, impulses,
                                           plan.neighbours or None)
        if plan.fill == "saturated":
            i = np.where(noise_rng.integers(0, 2, length) == 1, 2047, -2048)
            q = np.where(noise_rng.integers(0, 2, length) == 1, 2047, -2048)
            clipped = np.ones(length, dtype=bool)
        samples[ch] = (i, q)

        for burst, wave in placements[ch]:
            if not isinstance(burst, scenarios_ds.Burst):
                continue
            last_symbol = len(wave.bits if burst.symbols is None else wave.bits[:burst.symbols]) - 1
            sync_end = symbol_end_beat(wave.start, burst.ppm, ds_channel.SYNC_END_SYMBOL)
            crc_end = symbol_end_beat(wave.start, burst.ppm, last_symbol)
            crc_ok = "L" if burst.length > airframe.MAX_LENGTH else ("0" if burst.crc_error else "1")
            limits, ebn0 = header_bounds(burst, plan)
            clip = burst.clip if burst.clip is not None else expected_clip(clipped, sync_end,
                                                                           crc_end)
            absent = burst.absent or crc_ok == "L" or (crc_ok == "0" and plan.crc_drop)
            records.append(dict(
                ch=ch, code=burst.code, start=float(wave.start), length=burst.length,
                crc_ok=crc_ok, inv=int(burst.inverted), sync_end=sync_end, crc_end=crc_end,
                payload=burst.payload.hex(), absent=bool(absent), reason=burst.reason,
                clip=clip, freq=burst.freq, ppm=burst.ppm, level=burst.level,
                ebn0=None if math.isinf(ebn0) else ebn0, limits=limits, epoch=0,
                kind=burst.kind, sent_symbols=last_symbol + 1))
            for symbol, register, data in burst.writes:
                beat = int(round(wave.centre(symbol * ds_channel.CHIPS)))
                writes.append((beat * count + rank, channel_address(ch, register), data))
            for symbol, addr, data in burst.global_writes:
                beat = int(round(wave.centre(symbol * ds_channel.CHIPS)))
                writes.append((beat * count + rank, addr, data))

    # Reset before a sample index: every channel restarts its count there
    reset_beat = None
    if scenario.reset_at is not None:
        ch, index, symbol = scenario.reset_at
        wave = placements[ch][index][1]
        scenario.reset_sample = int(round(wave.centre(symbol * ds_channel.CHIPS)))
    if scenario.reset_sample is not None:
        sample = scenario.reset_sample
        reset_beat = sample * count
        writes += [(reset_beat, addr, data) for addr, data in
                   table_writes(scenario.table or words)]
        writes += [(reset_beat, channel_address(ch, REG_CFG), plans[ch].cfg()) for ch in chans]
        for record in records:
            if record["crc_end"] + 2 * SYMBOL_BEATS < sample:
                continue
            if record["start"] - 12 * CHIP_BEATS >= sample:
                for key in ("start", "sync_end", "crc_end"):
                    record[key] -= sample
                record["epoch"] = 1
            else:
                record["absent"] = True
                record["reason"] = "reset"

    writes.sort(key=lambda w: w[0])
    return dict(scenario=scenario, name=name, seed=seed, chans=chans, samples=samples,
                length=length, records=records, writes=writes, reset_beat=reset_beat,
                plans=plans)


# ----------------------------------------------------------------------------
# Files
# ----------------------------------------------------------------------------
def beat_stream(built):
    """Beats in slot order, with the scenario's fast runs and reset beat.

    Returns data, user and gap arrays and a map from the global beat numbers
    of the configuration to positions in the stream.
    """
    chans = built["chans"]
    count = len(chans)
    length = built["length"]
    i = np.stack([built["samples"][ch][0] for ch in chans], axis=1).reshape(-1)
    q = np.stack([built["samples"][ch][1] for ch in chans], axis=1).reshape(-1)
    data = (i & 0xFFF) | ((q & 0xFFF) << 16)
    user = np.tile(np.array(chans), length)
    gap = np.full(len(data), SLOT_CYCLES - 1, dtype=np.int64)
    run = built["scenario"].burst_beats
    if run:
        # Runs of beats at one per clock, each followed by the slots it used
        gap[:] = 0
        gap[run::run] = run * SLOT_CYCLES - run

    inserts = []
    for sample, beats, ch in built["scenario"].fast_runs:
        noise_rng = np.random.default_rng([built["seed"], ch, 3])
        level = built["plans"][ch].noise_dbfs
        sigma = math.sqrt(channel.dbfs_power(NOISE_DBFS_FAST if level is None else level) / 2)
        values = np.clip(np.round(sigma * noise_rng.standard_normal((2, beats))), -2048, 2047)
        words = (values[0].astype(np.int64) & 0xFFF) | ((values[1].astype(np.int64) & 0xFFF) << 16)
        # The run is followed by a pause in which the FIFO drains
        gaps = np.zeros(beats, dtype=np.int64)
        inserts.append((sample * count, words, np.full(beats, ch), gaps,
                        FIFO_DEPTH * SLOT_CYCLES))
    if built["reset_beat"] is not None:
        # A discarded beat marks the reset: every channel is disabled after it
        inserts.append((built["reset_beat"], np.zeros(1, dtype=np.int64), np.array([chans[0]]),
                        np.array([SLOT_CYCLES - 1]), None))

    positions = []
    for at, words, users, gaps, after in sorted(inserts, key=lambda item: -item[0]):
        if after is not None and at < len(gap):
            gap[at] = after
        data = np.insert(data, at, words)
        user = np.insert(user, at, users)
        gap = np.insert(gap, at, gaps)
        positions.append((at, len(words), after is None))

    def place(beat):
        shift = 0
        for at, size, marker in positions:
            if beat > at or (beat == at and not marker):
                shift += size
        return beat + shift

    return data, user, gap, place


def write_beats(path, data, user, gap):
    block = 1 << 20
    with open(path, "w") as out:
        for first in range(0, len(data), block):
            rows = zip(gap[first:first + block].tolist(), user[first:first + block].tolist(),
                       data[first:first + block].tolist())
            out.write("".join("%d %02x %08x\n" % row for row in rows))
    return len(data), int(gap.sum() + len(gap))


def write_files(out_dir, built):
    os.makedirs(out_dir, exist_ok=True)
    data, user, gap, place = beat_stream(built)
    total, cycles = write_beats(os.path.join(out_dir, "beats.hex"), data, user, gap)
    scenario = built["scenario"]
    records = built["records"]

    with open(os.path.join(out_dir, "config.txt"), "w") as out:
        for beat, addr, value in built["writes"]:
            out.write("%d %04x %08x\n" % (place(beat), addr, value))

    with open(os.path.join(out_dir, "frames.txt"), "w") as out:
        for r in records:
            out.write("%d %d %d %d %s %d %d %s\n" % (
                r["ch"], r["code"], int(round(r["start"])), r["length"], r["crc_ok"], r["inv"],
                r["sync_end"], r["payload"] or "-"))

    plans = built["plans"]
    truth = dict(
        scenario=built["name"], seed=built["seed"], criterion=scenario.criterion,
        channels=built["chans"], beats_per_channel=built["length"],
        timestamp_window=[TIMESTAMP_LOW, TIMESTAMP_HIGH],
        frames=records,
        cfg={str(ch): plans[ch].cfg() for ch in built["chans"]},
        crc_drop={str(ch): int(plans[ch].crc_drop) for ch in built["chans"]},
        counters=[list(c) for c in scenario.counters],
        ranges=[list(c) for c in scenario.ranges],
        noise_symbols={str(ch): built["length"] // SYMBOL_BEATS
                       for ch in scenario.noise_channels},
        ebn0=scenario.ebn0, ber_limit=None if scenario.ebn0 is None else
        bpsk_ber(scenario.ebn0 - BER_MARGIN_DB),
        ber_theory=None if scenario.ebn0 is None else bpsk_ber(scenario.ebn0),
        acq_target=ACQ_TARGET, false_start_limit=FALSE_START_LIMIT,
        compare_channel=scenario.compare_channel, free_channels=scenario.free_channels,
        fast_runs=[list(run) for run in scenario.fast_runs], reset=built["reset_beat"] is not None,
        min_bits=scenario.min_bits)
    with open(os.path.join(out_dir, "truth.json"), "w") as out:
        json.dump(truth, out, indent=1)

    lines = [
        ("scenario", built["name"]),
        ("seed", built["seed"]),
        ("criterion", scenario.criterion),
        ("channels", ",".join(str(ch) for ch in built["chans"])),
        ("beats", total),
        ("beats_per_channel", built["length"]),
        ("cycles_nominal", cycles),
        ("timeout_cycles", 2 * cycles + 400000 + scenario.sink_stall),
        ("frames_sent", len(records)),
        ("frames_expected", sum(1 for r in records if not r["absent"])),
        ("drain_cycles", 8192),
    ]
    if scenario.compare_channel is not None:
        lines.append(("compare_channel", scenario.compare_channel))
    if scenario.sink_stall:
        lines.append(("sink_stall_cycles", scenario.sink_stall))
    if built["reset_beat"] is not None:
        lines.append(("reset_before_beat", place(built["reset_beat"])))
    with open(os.path.join(out_dir, "expect.txt"), "w") as out:
        for key, value in lines:
            out.write("%s %s\n" % (key, value))
    return total, cycles


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--scenario", required=True, choices=sorted(scenarios_ds.SCENARIOS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    built = build(args.scenario, args.seed)
    total, cycles = write_files(args.out, built)
    print("%s seed %d: %d channels, %d beats, %d cycles, %d bursts" % (
        args.scenario, args.seed, len(built["chans"]), total, cycles, len(built["records"])))


if __name__ == "__main__":
    main()
