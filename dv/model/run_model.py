#!/usr/bin/env python3
# ============================================================================
# run_model.py : acquisition, error rate and lock time of the model
# ============================================================================

import argparse
import os
import re
import time

import numpy as np

import airframe
import channel
import demod
from gen_stimulus import bpsk_ber

RATE_NAMES = {0: "9.6", 1: "4.8", 2: "2.4"}
BER_MARGIN_DB = 1.0
ACQ_TARGET = 0.99
FALSE_START_LIMIT = 1.0
MAKE_TARGET = "make demod-model"
SECTION_TITLE = "10 Model results"
DOC = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "doc",
                   "demodulator.rst")

# Model configurations: the description as written, the same with the carrier
# frequency known (loaded at every REACQ, FLL held), with the search timer
# also restarted by every dotting run, and with both amendments that keep a
# real FLL (wide pair at 9.6 kbaud, search timer restarted by dotting runs).
CONFIGS = [
    ("As described", {}),
    ("Frequency known", dict(known_frequency=True)),
    ("Frequency known, timer", dict(known_frequency=True, search_from_dots=True)),
    ("Wide pair, timer", dict(fll_pair_9k6="wide", search_from_dots=True)),
]
BER_CONFIGS = ("As described", "Frequency known, timer")
TOLERANCES = (0.01, 0.02, 0.04)         # frequency error, in symbol rates
TOLERANCE_TRIALS = 100


# ----------------------------------------------------------------------------
# Trials
# ----------------------------------------------------------------------------

def corners(rng, trial):
    return ((2400.0, 100.0), (2400.0, -100.0), (-2400.0, 100.0), (-2400.0, -100.0))[trial % 4]


def spread(rng, trial):
    return float(rng.uniform(-2400, 2400)), float(rng.uniform(-100, 100))


def centred(rng, trial):
    return 0.0, 0.0


def make_trials(rate, count, ebn0, offsets, length, seed, lead=(16, 200), level=-25.0):
    """One burst per channel after a random stretch of noise, equally long."""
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
    return inputs, sent


def run(rate, inputs, options=None, gains=None):
    model = demod.Demodulator(len(inputs), rate, gains=gains, options=options)
    for k in range(inputs.shape[1]):
        model.step(inputs[:, k])
    return model


def score(model, sent, rate):
    spb = 4 << rate
    result = dict(count=len(sent), acquired=0, bits=0, errors=0, lock=[], delay=[])
    for trial, frame in enumerate(sent):
        hits = [f for f in model.frames[trial] if 0 <= f["timestamp"] - frame["sync_end"] <= 9 * spb]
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


def measure(rate, count, ebn0, offsets, length, seed, options=None, batch=100):
    total = None
    for first in range(0, count, batch):
        inputs, sent = make_trials(rate, min(batch, count - first), ebn0, offsets, length,
                                   seed + first)
        opts = dict(options or {})
        error = opts.pop("frequency_error", 0.0) * channel.BAUD[rate]
        if opts.pop("known_frequency", False):
            signs = np.where(np.arange(len(sent)) % 2 == 0, 1.0, -1.0)
            presets = np.array([f["freq"] for f in sent]) + error * signs
            opts["freq_preset"] = presets * 65536.0 / 38400.0
        result = score(run(rate, inputs, opts), sent, rate)
        if total is None:
            total = result
        else:
            for key in result:
                total[key] += result[key]
    return total


def false_starts(symbols, channels, options=None, seed=5):
    """Frame starts on noise at 9.6 kbaud with the squelch open."""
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
    return sum(1 for events in model.events for e, _ in events if e == "start")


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
    parser = argparse.ArgumentParser(description="Measure the reference demodulator")
    parser.add_argument("--trials", type=int, default=300, help="bursts per acquisition figure")
    parser.add_argument("--ber-frames", type=int, default=200, help="64-byte frames per BER point")
    parser.add_argument("--noise-symbols", type=int, default=25000, help="per noise channel")
    parser.add_argument("--write-doc", action="store_true", help="rewrite the model results section")
    args = parser.parse_args()
    start = time.time()
    configs = dict(CONFIGS)
    report = dict(acq=[], ber=[], noise=None, args=args)

    for name, options in CONFIGS:
        for rate in (0, 1, 2):
            result = measure(rate, args.trials, 10.0, spread, 4, 100 + rate, options)
            report["acq"].append((name, rate, result))
            print("acquisition %-24s %s kbaud: %5.1f %% of %d, lock %s symbols, "
                  "timestamp %s symbols  [%.0f s]" % (
                      name, RATE_NAMES[rate], percent(result), result["count"],
                      lock_text(result), delay_text(result), time.time() - start), flush=True)

    report["tolerance"] = []
    for error in TOLERANCES:
        row = []
        for rate in (0, 1, 2):
            options = dict(configs["Frequency known, timer"], frequency_error=error)
            result = measure(rate, TOLERANCE_TRIALS, 10.0, spread, 4, 200 + rate, options)
            row.append(result)
            print("tolerance %.2f of the symbol rate, %s kbaud: %5.1f %%  [%.0f s]" % (
                error, RATE_NAMES[rate], percent(result), time.time() - start), flush=True)
        report["tolerance"].append((error, row))

    for name in BER_CONFIGS:
        for label, offsets in (("0 Hz, 0 ppm", centred), ("+-2.4 kHz, +-100 ppm", corners)):
            for ebn0 in (4.0, 6.0, 7.0, 8.0):
                result = measure(0, args.ber_frames, ebn0, offsets, 64, 300 + int(ebn0),
                                 configs[name])
                report["ber"].append((name, label, ebn0, result))
                print("BER %-24s %-22s %4.1f dB: %s of %d bits (%d frames), theory %.2e, "
                      "limit %.2e  [%.0f s]" % (name, label, ebn0, ber_text(result), result["bits"],
                                                result["acquired"], bpsk_ber(ebn0),
                                                bpsk_ber(ebn0 - BER_MARGIN_DB),
                                                time.time() - start), flush=True)

    channels = 16
    starts = false_starts(args.noise_symbols, channels)
    report["noise"] = (starts, args.noise_symbols * channels)
    print("false starts: %d in %d noise symbols, %.2f per 100,000  [%.0f s]" % (
        starts, args.noise_symbols * channels, starts * 1e5 / (args.noise_symbols * channels),
        time.time() - start), flush=True)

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
    if match:
        doc = doc[:match.start()]
    doc = doc.rstrip("\n") + "\n\n" + section_text(report)
    with open(DOC, "w") as handle:
        handle.write(doc)


def table(header, rows):
    widths = [max(len(str(r[i])) for r in [header] + rows) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    line = lambda r: "  ".join(str(c).ljust(w) for c, w in zip(r, widths)).rstrip()
    return "\n".join([rule, line(header), rule] + [line(r) for r in rows] + [rule]) + "\n"


def ber_summary(rows):
    text = []
    for name in BER_CONFIGS:
        points = [(ebn0, r) for n, _, ebn0, r in rows if n == name]
        measured = [(ebn0, r) for ebn0, r in points if r["bits"] >= 8000]
        over = [ebn0 for ebn0, r in measured
                if r["errors"] / r["bits"] > bpsk_ber(ebn0 - BER_MARGIN_DB)]
        if not measured:
            text.append('In the configuration "%s" no point has enough bits.' % name)
        elif over:
            text.append('In the configuration "%s", %d of %d judged points exceed the '
                        'limit.' % (name, len(over), len(measured)))
        elif len(measured) == 1:
            text.append('In the configuration "%s", the only judged point is within the '
                        'limit.' % name)
        else:
            text.append('In the configuration "%s", all %d judged points are within the '
                        'limit.' % (name, len(measured)))
    return wrap(" ".join(text))


def tolerance_summary(report, acq):
    passing = [error for error, row in report["tolerance"]
               if min(percent(r) for r in row) >= 100 * ACQ_TARGET]
    lock = max(np.percentile(np.nan_to_num(acq[("Frequency known, timer", rate)]["lock"],
                                           posinf=1e9), 90) for rate in (0, 1, 2))
    budget = airframe.SYNC_END_SYMBOL + 4.5 - lock
    if not passing:
        return ("Even the smallest error of the table fails the target at some rate, so a "
                "frequency acquisition must come closer than %.2f of the symbol rate."
                % min(TOLERANCES))
    return ("An error of %.2f of the symbol rate still meets the target at every rate. "
            "With the 90th percentile lock time of the table above, a frequency "
            "acquisition that comes that close within about %.0f symbols of the burst "
            "start, together with a search timer restarted by dotting runs, would meet "
            "the target. The described FLL does not, with either pair at 9.6 kbaud."
            % (max(passing), budget))


def wrap(text, width=76):
    lines, line = [], ""
    for word in text.split():
        if line and len(line) + 1 + len(word) > width:
            lines.append(line)
            line = word
        else:
            line = (line + " " + word).strip()
    return "\n".join(lines + [line])


def section_text(report):
    args = report["args"]
    acq = {(name, rate): result for name, rate, result in report["acq"]}
    described = [percent(acq[("As described", rate)]) for rate in (0, 1, 2)]
    known = [percent(acq[("Frequency known", rate)]) for rate in (0, 1, 2)]
    timer = [percent(acq[("Frequency known, timer", rate)]) for rate in (0, 1, 2)]
    delays = sum((r["delay"] for r in acq.values()), [])
    starts, symbols = report["noise"]

    acq_rows = []
    for name, _ in CONFIGS:
        row = [name]
        for rate in (0, 1, 2):
            result = acq[(name, rate)]
            row.append("%.1f (%s)" % (percent(result), lock_text(result)))
        acq_rows.append(row)
    ber_rows = []
    for name, label, ebn0, result in report["ber"]:
        ber_rows.append([name, label, "%.0f" % ebn0, "%.2e" % bpsk_ber(ebn0),
                         "%.2e" % bpsk_ber(ebn0 - BER_MARGIN_DB), ber_text(result),
                         str(result["bits"])])

    verdict = "misses" if min(described) < 100 * ACQ_TARGET else "meets"
    parts = [
        SECTION_TITLE, "=" * len(SECTION_TITLE), "",
        "The reference model follows sections 1 to 9 in floating point, without the",
        "word lengths, tables and rounding of the RTL, and runs bursts from the",
        "channel synthesizer. Each burst follows a stretch of noise of 16 to 200",
        "symbols, so the squelch is already open when the preamble starts. Every",
        "figure in this section was measured by ``%s``." % MAKE_TARGET, "",
        "Four configurations are compared. The first is the description as written.",
        "The second loads the true carrier offset into the frequency word at every",
        "REACQ and holds the FLL, which shows the rest of the chain with an ideal",
        "frequency acquisition. The third also restarts the 128-symbol search timer",
        "at every dotting run. The fourth keeps the FLL but uses the wide pair in",
        "acquisition at 9.6 kbaud and restarts the search timer at every dotting run.",
        "",
        "10.1 Acquisition",
        "----------------", "",
        "The share of bursts delivered, in percent, is listed below for %d bursts" % args.trials,
        "per figure with 4-byte payloads at 10 dB Eb/N0, carrier offsets uniform over",
        "+-2.4 kHz and clock offsets uniform over +-100 ppm. The lock time in",
        "parentheses is the median and the 90th percentile, in symbols from the",
        "first preamble symbol to LOCK. Never means that fewer than half, or fewer",
        "than 90 %, of the bursts locked after their start.", "",
        table(["Configuration", "9.6 kbaud", "4.8 kbaud", "2.4 kbaud"], acq_rows),
        "The description as written %s the target of %.0f %% acquisition from the" % (
            verdict, 100 * ACQ_TARGET),
        "32-symbol preamble. With the frequency known, the timing loop, the PLL and",
        "the synchronizer of sections 6 to 8 deliver %.1f to %.1f %% of the bursts," % (
            min(timer), max(timer)),
        "once the search timer is restarted by dotting runs, so the frequency",
        "acquisition is what fails. Without that restart the search timeout falls",
        "inside a preamble in %.0f to %.0f %% of the bursts, because the squelch is" % (
            100 - max(known), 100 - min(known)),
        "open on the noise and the timer runs from the first open symbol.", "",
        wrap("The FLL cannot remove offsets of up to 2.4 kHz within the preamble for "
             "three reasons. In the model the narrow pair gives no error on the "
             "preamble, because its two tones fall symmetrically into the upper and "
             "lower lobes, so 4 Im(A conj(B)) is zero at any offset up to 0.25 of the "
             "symbol rate. Section 6.1 expects a response that peaks at 0.125, and the "
             "model follows the filters of section 5. The loop sees its own corrections "
             "only after the filter delay of 16 samples and the three samples of "
             "section 4.2, which limits its bandwidth to a few percent of the symbol "
             "rate. At 10 dB Eb/N0 the AGC also takes in noise of 0.4 (9.6 kbaud) to "
             "1.6 (2.4 kbaud) times the signal power in its 38.4 kHz band, so the "
             "in-band signal at the filters is 1.5 to 4 dB below the level at which the "
             "gains are stated."), "",
        "The share of bursts delivered when the frequency word is loaded with an",
        "error of a fraction of the symbol rate, the FLL held and the search timer",
        "restarted by dotting runs, is listed below (%d bursts per figure, signs" % (
            TOLERANCE_TRIALS),
        "alternating). It shows how close a frequency acquisition must come before",
        "the PLL of section 7 takes over.", "",
        table(["Error", "9.6 kbaud", "4.8 kbaud", "2.4 kbaud"],
              [["%.2f of the symbol rate" % error] + ["%.1f" % percent(r) for r in row]
               for error, row in report["tolerance"]]),
        wrap(tolerance_summary(report, acq)), "",
        "The delay from the beat that carries the centre of the last sync symbol to",
        "the TIMESTAMP beat is %.2f symbols on average (%.2f to %.2f) over the" % (
            np.mean(delays), min(delays), max(delays)),
        "delivered bursts.", "",
        "10.2 Bit error rate",
        "-------------------", "",
        "The bit error rate over the payloads of delivered 64-byte frames at",
        "9.6 kbaud is listed below, %d frames per point, next to coherent BPSK and" % (
            args.ber_frames),
        "the requirement's limit (theory at 1 dB less Eb/N0). The extremes alternate",
        "between +-2.4 kHz and +-100 ppm, and points with fewer than 8,000 bits",
        "are not judged.", "",
        table(["Configuration", "Offsets", "Eb/N0 dB", "Theory", "Limit", "Model", "Bits"],
              ber_rows),
        ber_summary(report["ber"]), "",
        "10.3 False starts",
        "-----------------", "",
        wrap("The described configuration, on 16 channels of noise alone at -40 dBFS "
             "with the squelch open (SQ_LEVEL 60) and the reset values of DOT_RUN and "
             "SYNC_ERR, made %d frame %s in %s symbols at 9.6 kbaud. That is %.2f per "
             "100,000 symbols, against the limit of %.0f." % (
                 starts, "start" if starts == 1 else "starts", format(symbols, ","),
                 starts * 1e5 / symbols, FALSE_START_LIMIT)), "",
    ]
    return "\n".join(parts)


if __name__ == "__main__":
    main()
