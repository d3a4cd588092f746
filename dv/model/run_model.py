#!/usr/bin/env python3
# ============================================================================
# run_model.py : acquisition, error rate and lock time of the model
# ============================================================================

import argparse
import os

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")
import re
import time
from multiprocessing import Pool

import numpy as np
from scipy import signal

import airframe
import channel
import demod
import run_neighbour_snr
from gen_stimulus import bpsk_ber

RATE_NAMES = {0: "9.6", 1: "4.8", 2: "2.4"}
BER_MARGIN_DB = 1.0
ACQ_TARGET = 0.99
FALSE_START_LIMIT = 1.0
MAKE_TARGET = "make demod-model"
SECTION_TITLE = "10 Model results"
KEPT_TITLE = "10.6 Cycle slips"
DOC = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "doc",
                   "demodulator.rst")
WORKERS = 3

# Model configurations: the acquisition of sections 3 to 8 as designed, the
# description before the redesign (squelch-aligned carrier window, wide-band
# squelch, sync found on LOCK), and the design with one measure taken back.
DESIGN = {}
CONFIGS = [
    ("As designed", DESIGN),
    ("Previous description", demod.PREVIOUS),
    ("No timing preset", dict(DESIGN, timing_preset=False)),
    ("PLL not normalised", dict(DESIGN, pll_normalised=False)),
    ("Sync found on LOCK", dict(DESIGN, sync_on_lock=True)),
    ("FLL acquisition gain", dict(DESIGN, fll_acq="acq", fll_wide_rates=(1, 2))),
    ("No band limit", dict(DESIGN, band_limit=False)),
    ("Settle 36 and 37", dict(DESIGN, sliding=dict(settle={1: 36, 2: 37, 4: 37}))),
    ("Loops as before", dict(DESIGN, **demod.LOOPS_BEFORE)),
]
BER_CONFIGS = ("As designed",)

# Neighbour cases: kind, level above the burst and rate (None: the burst's)
NEIGHBOURS = [("data", 0.0, None), ("data", 10.0, None), ("preamble", 0.0, None),
              ("preamble", 10.0, None), ("data", 10.0, 0)]
LOBES_8K4 = dict(DESIGN, narrow_taps=tuple(taps * 4.0 for taps in demod.band_edge_taps(0.625, 0.5)))
NEIGHBOUR_CONFIGS = [("As designed", DESIGN), ("No band limit", dict(DESIGN, band_limit=False)),
                     ("FLL held", dict(DESIGN, fll_scale=0.0)), ("Lobes to 8.4 kHz", LOBES_8K4)]

# Header SNR beside a 9.6 kbaud data neighbour 10 dB above: neighbour level
# (None: no neighbour), options, and the filters fed without the neighbour
LOOPS_BEFORE = dict(DESIGN, **demod.LOOPS_BEFORE)
SNR_CASES = [("No neighbour", None, DESIGN, ()), ("As designed", 10.0, DESIGN, ()),
             ("Matched filter clean", 10.0, DESIGN, ("mf",)),
             ("Loops as before", 10.0, LOOPS_BEFORE, ()),
             ("FLL held", 10.0, dict(DESIGN, fll_scale=0.0), ()),
             ("Lobes to 8.4 kHz", 10.0, LOBES_8K4, ()),
             ("Same, FLL held", 10.0, dict(LOBES_8K4, fll_scale=0.0), ())]

# The same with 32-byte payloads, carrier offsets towards the neighbour and
# clock offsets, Ps drawn per burst, and the loop measures taken back one by
# one. The last two rows take a long stretch of noise ahead of each burst,
# over which a running timing integrator drifts, and half the bursts.
OFFSET_STIMULUS = dict(case="offsets", levels=(-35.0, -20.0))
LONG_LEAD = (2000, 4000)
OFFSET_CASES = [("No neighbour", None, DESIGN, None), ("As designed", 10.0, DESIGN, None),
                ("FLL tracking", 10.0, dict(DESIGN, fll_track_scale=1.0), None),
                ("Timing acquisition to TRACK", 10.0, dict(DESIGN, timing_track_idle=False),
                 None),
                ("Loops as before", 10.0, LOOPS_BEFORE, None),
                ("As designed, long lead", 10.0, DESIGN, LONG_LEAD),
                ("Timing integrator in WAIT, long lead", 10.0, dict(DESIGN, timing_wait="loop"),
                 LONG_LEAD)]

# Search timeouts against a landing estimate: long noise lead-in, squelch
# open, REACQ on every search timeout as before or only after SETTLE
RACE_LEAD = (100, 600)
RACE_CONFIGS = [("As designed", DESIGN),
                ("REACQ on every timeout", dict(DESIGN, timeout_reacq="always")),
                ("Loops as before", dict(DESIGN, **demod.LOOPS_BEFORE))]


# ----------------------------------------------------------------------------
# Trials
# ----------------------------------------------------------------------------

def corners(rng, trial):
    return ((2400.0, 100.0), (2400.0, -100.0), (-2400.0, 100.0), (-2400.0, -100.0))[trial % 4]


def spread(rng, trial):
    freq = float(rng.uniform(-2400, 2400))
    if trial % 10 == 9:
        freq = 2400.0 if trial % 20 == 9 else -2400.0
    return freq, float(rng.uniform(-100, 100))


def centred(rng, trial):
    return 0.0, 0.0


def neighbour(rng, n, rate, kind, level, side):
    """A neighbour 12.5 kHz away behind the channelizer's filter.

    kind is "data" (random symbols) or "preamble" (alternating symbols, two
    tones, at 9.6 kbaud one of them 7.7 kHz from the channel's centre).
    """
    baud = channel.BAUD[rate]
    period = channel.SAMPLE_RATE / baud
    count = int(n / period) + 2 * channel.PULSE_SPAN + 2
    if kind == "data":
        symbols = rng.choice([-1.0, 1.0], count)
    else:
        symbols = np.where(np.arange(count) % 2 == 0, 1.0, -1.0)
    base = channel.shape(symbols, baud, 0.0, -channel.PULSE_SPAN * period, n)
    t = np.arange(n) / channel.SAMPLE_RATE
    tone = np.exp(1j * (2 * np.pi * side * channel.CHANNEL_SPACING * t + rng.uniform(0, 2 * np.pi)))
    taps = signal.remez(95, [0, channel.ADJACENT_CUTOFF, channel.ADJACENT_STOP,
                             channel.SAMPLE_RATE / 2], [1, 0], fs=channel.SAMPLE_RATE)
    return np.sqrt(channel.dbfs_power(level)) * signal.lfilter(taps, 1.0, base * tone)


def make_trials(rate, count, ebn0, offsets, length, seed, lead=(16, 200), level=-25.0,
                adjacent=None):
    """One burst per channel after a random stretch of noise, equally long.

    adjacent is (kind, dB above the burst, rate) of a neighbour, above the
    channel for even trials and below it for odd ones.
    """
    rng = np.random.default_rng(seed)
    baud = channel.BAUD[rate]
    spb = channel.SAMPLE_RATE / baud
    bursts, sent = [], []
    for trial in range(count):
        freq, ppm = offsets(rng, trial)
        payload = rng.integers(0, 256, length, dtype=np.uint8).tobytes()
        period = channel.samples_per_symbol(baud, ppm)
        start = (rng.integers(*lead) + channel.PULSE_SPAN) * spb + rng.uniform(0, spb)
        bursts.append(channel.Burst(airframe.frame_symbols(payload), baud, start, level,
                                    freq, ppm, rng.uniform(0, 2 * np.pi)))
        sent.append(dict(payload=payload, start=start, freq=freq,
                         sync_end=start + airframe.SYNC_END_SYMBOL * period))
    n = int(max(b.end() for b in bursts) + 24 * spb)
    noise = channel.noise_power(level, baud, ebn0) if ebn0 is not None else 0.0
    inputs = np.empty((count, n), dtype=complex)
    for trial, burst in enumerate(bursts):
        i, q, _ = channel.synthesize(n, [burst], rng, noise)
        inputs[trial] = i + 1j * q
        if adjacent is not None:
            kind, above, other = adjacent
            x = inputs[trial] + neighbour(rng, n, other, kind, level + above, 1 - 2 * (trial % 2))
            inputs[trial] = (np.clip(np.round(x.real), -2048, 2047)
                             + 1j * np.clip(np.round(x.imag), -2048, 2047))
    return inputs, sent


def run(rate, inputs, options=None, gains=None):
    model = demod.Demodulator(len(inputs), rate, gains=gains, options=options)
    for k in range(inputs.shape[1]):
        model.step(inputs[:, k])
    return model


def score(model, sent, rate):
    spb = 4 << rate
    result = dict(count=len(sent), acquired=0, bits=0, errors=0, lock=[], delay=[], land=[],
                  miss=[], opposite=0, early=0)
    baud = channel.BAUD[rate]
    for trial, frame in enumerate(sent):
        estimates = [e for e in model.estimates[trial] if e[0] >= frame["start"] - 4 * spb]
        if estimates:
            beat, estimate, word = estimates[0]
            miss = ((word + estimate) * 38400.0 / 65536.0 - frame["freq"]) / baud
            result["land"].append((beat - frame["start"]) / spb)
            result["miss"].append(abs(miss))
            result["opposite"] += int(abs(miss) > 0.5)
        else:
            result["land"].append(np.inf)
        hits = [f for f in model.frames[trial] if 0 <= f["timestamp"] - frame["sync_end"] <= 9 * spb]
        # a frame started inside the burst ahead of its sync word
        result["early"] += int(any(e == "start" and frame["start"] <= beat < frame["sync_end"]
                                   for e, beat in model.events[trial]))
        if hits:
            result["acquired"] += 1
            got = hits[0]
            result["delay"].append((got["timestamp"] - frame["sync_end"]) / spb)
            if got["length"] == len(frame["payload"]):
                result["bits"] += 8 * got["length"]
                result["errors"] += sum(bin(a ^ b).count("1")
                                        for a, b in zip(got["payload"], frame["payload"]))
        locks = [b for b in model.lock_beats[trial] if b >= frame["start"]]
        result["lock"].append((locks[0] - frame["start"]) / spb if locks else np.inf)
    return result


def measure(rate, count, ebn0, offsets, length, seed, options=None, batch=250, **trial):
    jobs = [(rate, min(batch, count - first), ebn0, offsets, length, seed + first, options, trial)
            for first in range(0, count, batch)]
    return merge(POOL.map(measure_batch, jobs))


def measure_batch(job):
    rate, count, ebn0, offsets, length, seed, options, trial = job
    inputs, sent = make_trials(rate, count, ebn0, offsets, length, seed, **trial)
    model = run(rate, inputs, options)
    result = score(model, sent, rate)
    result["lost"] = model.lost_estimates
    return result


def merge(results):
    total = None
    for result in results:
        if total is None:
            total = result
        else:
            for key in result:
                total[key] += result[key]
    return total


def false_starts(symbols, channels, options=None, seed=5):
    """Frame starts and carrier estimates on noise at 9.6 kbaud, squelch open."""
    jobs = [(symbols, channels // WORKERS, options, seed + k) for k in range(WORKERS)]
    results = POOL.map(false_starts_batch, jobs)
    return sum(r[0] for r in results), sum(r[1] for r in results), channels // WORKERS * WORKERS


def false_starts_batch(job):
    symbols, channels, options, seed = job
    rng = np.random.default_rng(seed)
    n = symbols * 4
    model = demod.Demodulator(channels, 0, options=options)
    power = channel.dbfs_power(-40.0)
    for first in range(0, n, 4096):
        block = channel.complex_noise(rng, channels * min(4096, n - first), power)
        block = np.round(block.real) + 1j * np.round(block.imag)
        block = block.reshape(channels, -1)
        for k in range(block.shape[1]):
            model.step(block[:, k])
    starts = sum(1 for events in model.events for e, _ in events if e == "start")
    estimates = sum(len(e) for e in model.estimates)
    return starts, estimates


def squelch_batch(job):
    """In-band RSSI of noise, and the squelch on noise and on bursts."""
    rate, count, seed, options = job
    rng = np.random.default_rng(seed)
    spb = 4 << rate
    noise = channel.noise_power(SQUELCH_BURST_DBFS, channel.BAUD[rate], 10.0)
    silent = rng.standard_normal((count, 400 * spb)) + 1j * rng.standard_normal((count, 400 * spb))
    silent = np.round(silent * np.sqrt(noise / 2))
    model = demod.Demodulator(count, rate, options=options)
    rssi = []
    for k in range(silent.shape[1]):
        model.step(silent[:, k])
        if k >= 100 * spb and k % spb == 0:
            rssi.append(10.0 ** (model.rssi_exact / 10.0))
    level = int(np.ceil(10 * np.log10(np.mean(rssi))))

    # squelch 3 dB or more above the noise, then noise alone and bursts
    params = dict(sq_level=-(level + 3))
    model = demod.Demodulator(count, rate, options=options, params=params)
    opened = 0
    for k in range(silent.shape[1]):
        model.step(silent[:, k])
        if k >= 100 * spb:
            opened += int(model.squelch.sum())
    inputs, sent = make_trials(rate, count, 10.0, spread, 4, seed + 1, level=SQUELCH_BURST_DBFS)
    model = demod.Demodulator(count, rate, options=options, params=params)
    first = np.full(count, np.inf)
    begin = np.array([s["start"] for s in sent])
    for k in range(inputs.shape[1]):
        model.step(inputs[:, k])
        newly = model.squelch & np.isinf(first) & (k >= begin)
        first[newly] = k
    delay = np.array([(first[t] - s["start"]) / spb for t, s in enumerate(sent)])
    return level, opened / (count * 300 * spb), delay


SQUELCH_BURST_DBFS = -25.0


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def percent(result):
    return 100.0 * result["acquired"] / result["count"]


def lock_text(result):
    lock = np.nan_to_num(np.array(result["lock"]), posinf=1e9)
    text = []
    for q in (50, 90):
        value = np.percentile(lock, q, method="higher")
        text.append("%.0f" % value if value < 1e9 else "never")
    return " / ".join(text)


def main():
    global POOL
    parser = argparse.ArgumentParser(description="Measure the reference demodulator")
    parser.add_argument("--bursts", type=int, default=1000,
                        help="bursts per rate for the design as written")
    parser.add_argument("--trials", type=int, default=300,
                        help="bursts per rate for the other configurations")
    parser.add_argument("--ber-frames", type=int, default=200, help="64-byte frames per BER point")
    parser.add_argument("--noise-symbols", type=int, default=25000, help="per noise channel")
    parser.add_argument("--noise-channels", type=int, default=48)
    parser.add_argument("--neighbour-bursts", type=int, default=100, help="per neighbour case")
    parser.add_argument("--snr-bursts", type=int, default=600,
                        help="per case of the header SNR beside a neighbour")
    parser.add_argument("--offset-bursts", type=int, default=1200,
                        help="per case of the header SNR and FREQ with offsets")
    parser.add_argument("--race-bursts", type=int, default=500)
    parser.add_argument("--write-doc", action="store_true", help="rewrite the model results section")
    args = parser.parse_args()
    start = time.time()
    POOL = Pool(WORKERS)
    configs = dict(CONFIGS)
    report = dict(acq=[], ber=[], noise=None, args=args)

    for name, options in CONFIGS:
        count = args.bursts if name == "As designed" else args.trials
        for rate in (0, 1, 2):
            result = measure(rate, count, 10.0, spread, 4, 100 + rate, options)
            report["acq"].append((name, rate, result))
            print("acquisition %-22s %s kbaud: %5.1f %% of %d, lock %s symbols, "
                  "timestamp %s symbols  [%.0f s]" % (
                      name, RATE_NAMES[rate], percent(result), result["count"],
                      lock_text(result), delay_text(result), time.time() - start), flush=True)
            if name == "As designed":
                print("estimate %s kbaud: %s" % (RATE_NAMES[rate], " ".join(
                    "%s %s" % pair for pair in zip(ESTIMATE_COLUMNS[1:], estimate_row(result)))),
                    flush=True)

    for name in BER_CONFIGS:
        for rate, label, offsets in ((0, "0 Hz, 0 ppm", centred),
                                     (0, "+-2.4 kHz, +-100 ppm", corners),
                                     (2, "+-2.4 kHz, +-100 ppm", corners)):
            for ebn0 in (4.0, 6.0, 7.0, 8.0):
                if rate == 2 and ebn0 != 7.0:
                    continue
                result = measure(rate, args.ber_frames, ebn0, offsets, 64, 300 + int(ebn0),
                                 configs[name], batch=50)
                report["ber"].append((name, rate, label, ebn0, result))
                print("BER %s kbaud %-22s %4.1f dB: %s of %d bits (%d frames), theory %.2e, "
                      "limit %.2e  [%.0f s]" % (RATE_NAMES[rate], label, ebn0, ber_text(result),
                                                result["bits"], result["acquired"],
                                                bpsk_ber(ebn0), bpsk_ber(ebn0 - BER_MARGIN_DB),
                                                time.time() - start), flush=True)

    report["neighbour"] = []
    for name, options in NEIGHBOUR_CONFIGS:
        for rate in ((0, 1, 2) if name == "As designed" else (0,)):
            for kind, above, fixed in NEIGHBOURS:
                if fixed == rate:
                    continue
                other = rate if fixed is None else fixed
                result = measure(rate, args.neighbour_bursts, 10.0, spread, 4, 500 + rate, options,
                                 batch=50, adjacent=(kind, above, other))
                report["neighbour"].append((name, rate, kind, other, above, result))
                print("neighbour %-14s %s kbaud, %-8s at %s kbaud %+3.0f dB: %5.1f %% of %d, %d "
                      "without an estimate  [%.0f s]" % (
                          name, RATE_NAMES[rate], kind, RATE_NAMES[other], above,
                          percent(result), result["count"], np.isinf(result["land"]).sum(),
                          time.time() - start), flush=True)

    report["snr"] = []
    for name, above, options, genie in SNR_CASES:
        rows, sent = run_neighbour_snr.measure(POOL, args.snr_bursts, 10.0, above, options, genie,
                                               900)
        report["snr"].append((name, sent, run_neighbour_snr.summary(rows, 10.0)))
        run_neighbour_snr.report("SNR beside a neighbour, " + name, rows, sent, 10.0)

    report["offsets"] = []
    for name, above, options, lead in OFFSET_CASES:
        stimulus = dict(OFFSET_STIMULUS, **({} if lead is None else dict(lead=lead)))
        bursts = args.offset_bursts if lead is None else args.offset_bursts // 2
        rows, sent = run_neighbour_snr.measure(POOL, bursts, 10.0, above, options, (), 900,
                                               stimulus)
        report["offsets"].append((name, sent, run_neighbour_snr.summary(rows, 10.0)))
        run_neighbour_snr.report("SNR and FREQ with offsets, " + name, rows, sent, 10.0)

    report["race"] = []
    for name, options in RACE_CONFIGS:
        result = measure(0, args.race_bursts, 10.0, spread, 4, 600, options, lead=RACE_LEAD)
        report["race"].append((name, result))
        print("race %-24s: %5.1f %% of %d, %d estimates lost to a REACQ, %d early starts  "
              "[%.0f s]" % (name, percent(result), result["count"], result["lost"],
                            result["early"], time.time() - start), flush=True)

    starts, estimates, channels = false_starts(args.noise_symbols, args.noise_channels, DESIGN)
    symbols = args.noise_symbols * channels
    report["noise"] = (starts, estimates, symbols)
    print("false starts: %d in %d noise symbols, %.2f per 100,000; %d carrier estimates  "
          "[%.0f s]" % (starts, symbols, starts * 1e5 / symbols, estimates, time.time() - start),
          flush=True)

    report["squelch"] = POOL.map(squelch_batch, [(rate, 100, 400 + rate, DESIGN)
                                                 for rate in (0, 1, 2)])
    for rate, (level, opened, delay) in zip((0, 1, 2), report["squelch"]):
        print("squelch %s kbaud: noise reads %d dBFS, open %.4f %% of the noise samples, "
              "opens on %d of %d bursts, by symbol %.1f (median) and %.1f (max)  [%.0f s]" % (
                  RATE_NAMES[rate], level, 100 * opened, np.isfinite(delay).sum(), len(delay),
                  np.median(delay), np.max(delay), time.time() - start), flush=True)

    POOL.close()
    if args.write_doc:
        write_section(report)


def ber_text(result):
    if not result["bits"]:
        return "none"
    return "%.2e" % (result["errors"] / result["bits"])


def delay_text(result):
    if not result["delay"]:
        return "none"
    return "%.2f (%.2f to %.2f)" % (np.mean(result["delay"]), min(result["delay"]),
                                    max(result["delay"]))


def write_section(report):
    with open(DOC) as handle:
        doc = handle.read()
    match = re.search(r"^%s\n=+\n" % re.escape(SECTION_TITLE), doc, re.M)
    # The cycle-slip subsection is measured by slip_model.py and is kept
    kept = re.search(r"^%s\n-+\n.*" % re.escape(KEPT_TITLE), doc, re.M | re.S)
    if match:
        doc = doc[:match.start()]
    doc = doc.rstrip("\n") + "\n\n" + section_text(report)
    if kept:
        doc = doc.rstrip("\n") + "\n\n" + kept.group(0)
    with open(DOC, "w") as handle:
        handle.write(doc)


def table(header, rows):
    widths = [max(len(str(r[i])) for r in [header] + rows) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    line = lambda r: "  ".join(str(c).ljust(w) for c, w in zip(r, widths)).rstrip()
    return "\n".join([rule, line(header), rule] + [line(r) for r in rows] + [rule]) + "\n"


def ber_summary(rows):
    measured = [(ebn0, r) for _, _, _, ebn0, r in rows if r["bits"] >= 8000]
    over = [ebn0 for ebn0, r in measured
            if r["errors"] / r["bits"] > bpsk_ber(ebn0 - BER_MARGIN_DB)]
    if not measured:
        return "No point has enough bits to be judged."
    if over:
        return "%d of the %d judged points exceed the limit." % (len(over), len(measured))
    return "All %d judged points are within the limit." % len(measured)


def wrap(text, width=76):
    lines, line = [], ""
    for word in text.split():
        if line and len(line) + 1 + len(word) > width:
            lines.append(line)
            line = word
        else:
            line = (line + " " + word).strip()
    return "\n".join(lines + [line])


ESTIMATE_COLUMNS = ["Rate", "Landing median", "90th", "99th", "Max", "Error rms",
                    "99th", "Max", "Wrong turn"]


def estimate_row(result):
    land = np.array(result["land"])
    landed = land[np.isfinite(land)]
    miss = np.array(result["miss"])
    right = miss[miss <= 0.5]
    row = ["%.1f" % np.percentile(landed, q) for q in (50, 90, 99)] + ["%.1f" % landed.max()]
    row += ["%.4f" % np.sqrt(np.mean(right ** 2)), "%.4f" % np.percentile(right, 99),
            "%.4f" % right.max(), "%d" % result["opposite"]]
    if len(landed) < len(land):
        row[-1] += ", %d none" % (len(land) - len(landed))
    return row


def neighbour_text(rows):
    found = {(name, rate, kind, other, above): percent(result)
             for name, rate, kind, other, above, result in rows}
    design = [found[("As designed", 0, kind, 0, 10.0)] for kind in ("data", "preamble")]
    before = [found[("No band limit", 0, kind, 0, 10.0)] for kind in ("data", "preamble")]
    held = found[("FLL held", 0, "data", 0, 10.0)]
    lobes = found[("Lobes to 8.4 kHz", 0, "data", 0, 10.0)]
    short = [(RATE_NAMES[rate], kind, RATE_NAMES[other], above, value)
             for (name, rate, kind, other, above), value in sorted(found.items())
             if name == "As designed" and value < 100 * ACQ_TARGET]
    text = ("With a 9.6 kbaud neighbour 10 dB above a 9.6 kbaud burst, the band limit of "
            "section 4.4.1 raises the share delivered from %.1f to %.1f %% with random data "
            "and from %.1f to %.1f %% with a preamble. " % (before[0], design[0], before[1],
                                                              design[1]))
    if short:
        cases = ["%s kbaud with %s at %s kbaud %+.0f dB (%.1f %%)" % case for case in short]
        text += ("The target of %.0f %% is not reached next to such neighbours in %d cases, "
                 "so the neighbour problem is not yet solved: %s. " % (
                     100 * ACQ_TARGET, len(short), ", ".join(cases)))
    text += ("Random data 10 dB above gives %.1f %% with the FLL held after the estimate and "
             "%.1f %% with a narrow pair of f0 0.625 and W 0.5, whose upper lobe reaches 8.4 "
             "kHz at 9.6 kbaud and takes in the leakage. The rest of the loss lies in the "
             "carrier estimate, which does not land on many of these bursts. A preamble "
             "neighbour at 9.6 kbaud puts a tone at 7.7 kHz, which the band limit cannot "
             "separate from the outer preamble tone of a burst at a 2.4 kHz offset (7.2 kHz)."
             % (held, lobes))
    return text


def snr_text(rows):
    found = dict((name, f) for name, _, f in rows)
    design, clean = found["As designed"], found["Matched filter clean"]
    before = found["Loops as before"]
    lobes, held = found["Lobes to 8.4 kHz"], found["Same, FLL held"]
    return ("The neighbour's leakage through the matched filter lies %.0f dB below the noise, "
            "and with the matched filter fed without the neighbour %d of %d restarted frames "
            "read outside the bound, against %d of %d. The narrow pair of section 5 leaves a "
            "phase error of %.1f dB (%.1f dB without a neighbour), and the worst restarted "
            "frame reads %+.2f dB. With lobes to 8.4 kHz the phase error is %.1f dB and %d of "
            "%d restarted frames read outside the bound, against %d of %d with the FLL held "
            "after the estimate. The %d frames that the PLL did not restart within the burst, "
            "because no carrier estimate landed in it, read %+.2f to %+.2f dB, %d of them "
            "outside the bound, and %d carry CRC errors, although the count limit of section "
            "7.1 still leaves about 5 %% of the noise ahead of the burst in A and V at sync "
            "found. The timing loop runs while the estimator waits (section 6.3), so such a "
            "burst is timed over its preamble. With the loops as before, the timing loop held "
            "while the estimator waited, the %d such frames read %+.2f to %+.2f dB, %d of them "
            "outside the bound, because the PLL acquired the burst with the timing that the "
            "loop had on the noise." % (
                -design["leakage"], clean["outside"], clean["restarted"], design["outside"],
                design["restarted"], design["quadrature"], found["No neighbour"]["quadrature"],
                design["worst"], lobes["quadrature"], lobes["outside"], lobes["restarted"],
                held["outside"], held["restarted"], design["others"], design["others_low"],
                design["others_high"], design["others_outside"], design["others_crc"],
                before["others"], before["others_low"], before["others_high"],
                before["others_outside"]))


def offsets_text(rows):
    found = dict((name, f) for name, _, f in rows)
    design, tracking = found["As designed"], found["FLL tracking"]
    timing, before = found["Timing acquisition to TRACK"], found["Loops as before"]
    long, integrator = found["As designed, long lead"], found["Timing integrator in WAIT, long lead"]
    freq = max(max(abs(f["freq_low"]), abs(f["freq_high"])) for _, _, f in rows)
    return ("Once the estimate has landed, the derotator moves the neighbour 2u closer to the "
            "channel centre, and its roll-off from 5.1 kHz enters the upper lobe of the narrow "
            "pair. An FLL that tracks at its acquisition gain drags and jitters the carrier "
            "within the frame, so the phase error rises from %.1f to %.1f dB relative to the "
            "noise and %d of %d frames read outside the bound of +-2 dB, against %d of %d with "
            "the FLL held in tracking (section 4.2). The acquisition gains of the timing loop "
            "up to TRACK let the same leakage move the timing, which raises the timing error "
            "from %.1f to %.1f dB and leaves %d frames outside. The loops as before leave %d "
            "outside, down to %+.2f dB. After 2000 to 4000 symbols of noise alone, a timing "
            "integrator that runs while the estimator waits has drifted, and %d of the %d "
            "frames without an estimate then read outside the bound, down to %+.2f dB, against "
            "%d of %d with the integrator held (section 6.3). FREQ lies within %.0f Hz of the "
            "offset sent on every delivered frame of the table, %s the bound of +-0.02 Rs "
            "(192 Hz)." % (
                design["quadrature"], tracking["quadrature"], tracking["beyond"],
                tracking["frames"], design["beyond"], design["frames"], design["in_phase"],
                timing["in_phase"], timing["beyond"], before["beyond"], before["low"],
                integrator["others_outside"], integrator["others"], integrator["others_low"],
                long["others_outside"], long["others"], freq,
                "inside" if freq <= 192 else "beyond"))


def race_text(rows):
    found = dict(rows)
    design, before = found["As designed"], found["Loops as before"]
    if not design["early"]:
        return "The design started no frame inside a burst ahead of its sync word."
    return ("The design started %d %s inside a burst ahead of its sync word, against %d with "
            "the loops as before. The timing loop times the preamble while the estimator "
            "waits (section 6.3), so the preamble can decode before the estimate lands, and "
            "the decisions of the preamble and the zero symbols of SETTLE (section 6.4) can "
            "then match the sync word within the bit errors that SYNC_ERR accepts." % (
                design["early"], "frame" if design["early"] == 1 else "frames",
                before["early"]))


def section_text(report):
    args = report["args"]
    acq = {(name, rate): result for name, rate, result in report["acq"]}
    design = [percent(acq[("As designed", rate)]) for rate in (0, 1, 2)]
    delays = acq[("As designed", 0)]["delay"] + acq[("As designed", 1)]["delay"] \
        + acq[("As designed", 2)]["delay"]
    starts, estimates, symbols = report["noise"]

    acq_rows = []
    for name, _ in CONFIGS:
        row = [name, str(acq[(name, 0)]["count"])]
        for rate in (0, 1, 2):
            result = acq[(name, rate)]
            row.append("%.1f (%s)" % (percent(result), lock_text(result)))
        acq_rows.append(row)
    ber_rows = []
    for name, rate, label, ebn0, result in report["ber"]:
        ber_rows.append([RATE_NAMES[rate], label, "%.0f" % ebn0, "%.2e" % bpsk_ber(ebn0),
                         "%.2e" % bpsk_ber(ebn0 - BER_MARGIN_DB), ber_text(result),
                         str(result["bits"])])
    squelch_rows = []
    for rate, (level, opened, delay) in zip((0, 1, 2), report["squelch"]):
        squelch_rows.append([RATE_NAMES[rate], "%d" % level, "%.4f" % (100 * opened),
                             "%d of %d" % (np.isfinite(delay).sum(), len(delay)),
                             "%.1f" % np.median(delay), "%.1f" % np.max(delay)])

    neighbour_rows = [[name, RATE_NAMES[rate], kind, RATE_NAMES[other], "%+.0f" % above,
                       "%.1f" % percent(result), "%d" % np.isinf(result["land"]).sum()]
                      for name, rate, kind, other, above, result in report["neighbour"]]
    offset_rows = [[name, str(f["frames"]), "%+.2f" % f["all_mean"], "%+.2f" % f["low"], "%+.2f" % f["high"], str(f["beyond"]),
                    "%+.1f" % f["quadrature"], "%+.1f" % f["in_phase"],
                    "%+.0f to %+.0f" % (f["freq_low"], f["freq_high"])]
                   for name, sent, f in report["offsets"]]
    snr_rows = [[name, str(f["frames"]), str(f["restarted"]), "%+.2f" % f["mean"],
                 "%+.2f" % f["worst"], str(f["outside"]), str(f["others"]),
                 str(f["others_outside"]),
                 "%+.1f" % f["leakage"] if f["leakage"] > -200 else "none",
                 "%+.1f" % f["quadrature"]] for name, sent, f in report["snr"]]
    race_rows = [[name, str(result["count"]), "%.1f" % percent(result), str(result["lost"]),
                  str(result["early"])] for name, result in report["race"]]
    verdict = "meets" if min(design) >= 100 * ACQ_TARGET else "misses"
    parts = [
        SECTION_TITLE, "=" * len(SECTION_TITLE), "",
        wrap("The reference model follows sections 1 to 9 in floating point, without "
             "the word lengths, tables and rounding of the RTL, and runs bursts from the "
             "channel synthesizer. Each burst follows a stretch of noise of 16 to 200 "
             "symbols, with a random timing and carrier phase, at -25 dBFS with the "
             "squelch at its reset level (SQ_LEVEL 60), so the squelch is open on the "
             "noise ahead of the burst. Every figure in this section was measured by "
             "``%s``." % MAKE_TARGET), "",
        wrap("Nine configurations are compared. The first is the design as described in "
             "sections 3 to 9. The second is the description before the acquisition "
             "was revised: the carrier window of 16 symbols aligned on the wide-band "
             "squelch, six settling symbols, the PLL gain set by the input level and "
             "sync found waiting for LOCK. The next four each take one measure back "
             "from the design: the timing preset of section 4.4.3, the amplitude "
             "normalisation of section 7.1, the release of sync found from LOCK "
             "(section 8.1), and the FLL in acquisition at its former gain with the "
             "wide pair at 4.8 and 2.4 kbaud. The seventh and eighth take the band limit of "
             "section 4.4.1 away at 9.6 kbaud, and hold SETTLE until the filters "
             "contain only corrected samples (36 samples at 9.6 kbaud and 37 at the "
             "other rates, section 4.4.2). The ninth restores the loop gating of the "
             "earlier design: the timing loop held while the estimator is busy, its "
             "acquisition gains until TRACK, and the FLL tracking at its acquisition gain "
             "(sections 4.2 and 6.3). The model delivers REACQ and TRACK events 8 "
             "beats after the symbol that raised them, as the event store does, and a "
             "symbol takes SETTLE from the sample that strobes it (section 6.4)."), "",
        "10.1 Acquisition",
        "----------------", "",
        wrap("The share of bursts delivered, in percent, is listed below with 4-byte "
             "payloads at 10 dB Eb/N0, carrier offsets uniform over +-2.4 kHz with "
             "every tenth burst at one of the extremes, and clock offsets uniform over "
             "+-100 ppm. The lock time in parentheses is the median and the 90th "
             "percentile, in symbols from the first preamble symbol to LOCK."), "",
        table(["Configuration", "Bursts", "9.6 kbaud", "4.8 kbaud", "2.4 kbaud"], acq_rows),
        wrap("The design %s the target of %.0f %% of frames acquired from the 32-symbol "
             "preamble at every rate, with %.1f, %.1f and %.1f %% at 9.6, 4.8 and 2.4 "
             "kbaud." % (verdict, 100 * ACQ_TARGET, design[0], design[1], design[2])), "",
        wrap("The carrier estimates of the design are listed below, from the same "
             "bursts. The landing is the symbol of the burst, counted from the first "
             "preamble symbol at the input, at which the estimate leaves the estimator. "
             "The error is the carrier offset left after the estimate, in units of the "
             "symbol rate, over the bursts whose estimate took the right whole turn. "
             "Wrong turn counts the estimates more than half a symbol rate off."), "",
        table(ESTIMATE_COLUMNS, [[RATE_NAMES[rate]] + estimate_row(acq[("As designed", rate)])
                                 for rate in (0, 1, 2)]),
        wrap("The delay from the beat that carries the centre of the last sync symbol "
             "to the TIMESTAMP beat is %.2f symbols on average (%.2f to %.2f) over the "
             "delivered bursts of the design." % (np.mean(delays), min(delays),
                                                  max(delays))), "",
        "10.2 Bit error rate",
        "-------------------", "",
        wrap("The bit error rate over the payloads of delivered 64-byte frames is "
             "listed below, %d frames per point, next to coherent BPSK and the "
             "requirement's limit (theory at 1 dB less Eb/N0). At the extremes the "
             "bursts take the four combinations of +-2.4 kHz and +-100 ppm in turn, "
             "and points with fewer than 8,000 bits are not judged." % args.ber_frames), "",
        table(["Rate", "Offsets", "Eb/N0 dB", "Theory", "Limit", "Model", "Bits"], ber_rows),
        ber_summary(report["ber"]), "",
        "10.3 False starts and squelch",
        "-----------------------------", "",
        wrap("On %d channels of noise alone at -40 dBFS at 9.6 kbaud, with the "
             "squelch open (SQ_LEVEL 60) and the reset values of DOT_RUN and SYNC_ERR, "
             "the design made %d frame %s in %s symbols, %.2f per 100,000 symbols "
             "against the limit of %.0f. The carrier estimator gave %d estimates on "
             "the same noise." % (
                 args.noise_channels // WORKERS * WORKERS, starts,
                 "start" if starts == 1 else "starts", format(symbols, ","),
                 starts * 1e5 / symbols, FALSE_START_LIMIT, estimates)), "",
        wrap("The squelch was measured on 100 channels per rate. The in-band RSSI of "
             "noise alone at the level of a 10 dB Eb/N0 burst at -25 dBFS was read "
             "first, and SQ_LEVEL was then set 3 dB above it. The share of the noise "
             "samples with the squelch open and the symbol of the preamble at which "
             "the squelch opened on such bursts are listed below."), "",
        table(["Rate", "Noise RSSI dBFS", "Open on noise (%)", "Bursts opened",
               "Median symbol", "Latest symbol"], squelch_rows),
        "10.4 Adjacent channels",
        "----------------------", "",
        wrap("Each burst of this test has a neighbour 12.5 kHz above or below it, in "
             "turn, behind the channelizer's filter (pass band to 7.5 kHz, stop band "
             "from 11 kHz). The neighbour sends random data or an endless alternating "
             "preamble, at the level of the burst or 10 dB above it, at the rate of the "
             "burst or at 9.6 kbaud. The bursts are those of section 10.1, %d per case. "
             "The share delivered and the bursts that brought no estimate are listed "
             "below." % args.neighbour_bursts), "",
        table(["Configuration", "Rate", "Neighbour", "Its rate", "Level dB", "Delivered (%)",
               "No estimate"], neighbour_rows),
        wrap(neighbour_text(report["neighbour"])), "",
        wrap("The header SNR of 9.6 kbaud bursts beside a random-data neighbour at 9.6 "
             "kbaud 10 dB above is listed below, %d bursts per row with 4-byte payloads at "
             "10 dB Eb/N0 without carrier or clock offset, after 16 to 200 symbols of noise "
             "(``python3 dv/model/run_neighbour_snr.py --bursts 600 --genie --narrow "
             "0.625,0.5,1`` prints the same rows). The burst, "
             "its noise and the neighbour are also carried apart through the gain, derotator "
             "and filters of the channel and interpolated at the strobes and phase of the PLL. "
             "Restarted counts the delivered frames whose PLL restarted within the burst, with "
             "the mean and worst SNR error in dB and the count outside +-3 dB, and Others the "
             "rest. Leakage is the neighbour's power at the symbols and Phase the power of the "
             "burst's own symbols in Q, both in dB relative to the noise, the median over the "
             "restarted frames. Matched filter clean takes the matched filter's input without "
             "the neighbour, and lobes to 8.4 kHz is the narrow pair of f0 0.625 and W 0.5."
             % args.snr_bursts), "",
        table(["Configuration", "Frames", "Restarted", "Mean", "Worst", "Outside", "Others",
               "Outside", "Leakage", "Phase"], snr_rows),
        wrap(snr_text(report["snr"])), "",
        wrap("The header SNR and FREQ of 9.6 kbaud bursts with 32-byte payloads beside the "
             "same neighbour are listed below, %d bursts per row at 10 dB Eb/N0 with Ps drawn "
             "from -35 to -20 dBFS per burst. The burst's carrier lies u towards the neighbour "
             "and the neighbour's lies u towards the burst from its own channel centre, u "
             "drawn from 350 to 700 Hz per burst, so the two carriers are 11.1 to 11.8 kHz "
             "apart, and the clock offsets are drawn within +-100 ppm "
             "(``python3 dv/model/run_neighbour_snr.py --case offsets --levels=-35,-20 "
             "--bursts %d`` prints the first two rows). Every delivered frame is counted. "
             "Mean, Low and High give the SNR error in dB and Outside the frames beyond +-2 "
             "dB. Phase and Timing are the median power of the burst's own symbols in Q and "
             "in I, relative to the noise, and FREQ the range of the header FREQ less the "
             "offset sent, in Hz towards the neighbour. FLL tracking tracks at the "
             "acquisition gain, Timing acquisition to TRACK keeps the acquisition gains of "
             "the timing loop until TRACK, and Loops as before takes both back and holds "
             "the timing loop while the estimator waits. The last two rows take %d bursts "
             "each after %d to %d symbols of noise alone, and Timing integrator in WAIT lets "
             "the integrator of the timing loop run while the estimator waits."
             % (args.offset_bursts, args.offset_bursts, args.offset_bursts // 2,
                LONG_LEAD[0], LONG_LEAD[1])), "",
        table(["Configuration", "Frames", "Mean", "Low", "High", "Outside", "Phase", "Timing",
               "FREQ (Hz)"], offset_rows),
        wrap(offsets_text(report["offsets"])), "",
        "10.5 Search timeouts",
        "--------------------", "",
        wrap("The bursts of this test follow %d to %d symbols of noise at 9.6 kbaud, so "
             "searches opened by the squelch time out ahead of the burst, some of them "
             "while the estimate lands. The design raises REACQ at a search timeout "
             "only after SETTLE (section 8.3), and is compared with a REACQ on every "
             "search timeout and with the loops as before. A lost estimate is a REACQ that reached the estimator "
             "in SOLVE or SETTLE, and an early start a frame started inside the burst "
             "ahead of its sync word, which ends with the burst lost." % RACE_LEAD), "",
        table(["Configuration", "Bursts", "Delivered (%)", "Lost estimates", "Early starts"],
              race_rows),
        wrap(race_text(report["race"])), "",
    ]
    return "\n".join(parts)


if __name__ == "__main__":
    main()
