#!/usr/bin/env python3
# ============================================================================
# run_neighbour_probe.py : header bounds beside neighbours, by case
# ============================================================================
"""Scores the header fields of the neighbour surveys case by case.

The surveys of scenarios_neighbour_probe.py are built as gen_stimulus.py
builds them and run through the floating-point model, or, with --design,
the received.txt of a survey folder that the simulator wrote is scored
instead. Every delivered frame is matched with the frame sent as the result
checker matches it and bounded by scenarios_meta.header_bounds. One row is
printed per rate pair, offset mode, Es/N0 and length, with the frames sent
and delivered and, per field, the frames outside the bound and the error
range, followed by a line for every frame outside. The model's SNR is not
rounded to the 0.25 dB of the header. --silent runs the model on the same
bursts and noise with the neighbour left out, which the channel synthesizer
draws after the noise, so a frame outside its bound can be told apart from
one that is outside without the neighbour.
"""

import argparse
import os

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")
from multiprocessing import Pool

import numpy as np

import check_results
import demod
import gen_stimulus
import scenarios_meta
import scenarios_neighbour_probe as probe

FREQ_LSB_HZ = 38400.0 / 65536.0
MATCH_SYMBOLS = 9.0
DELAY_SYMBOLS = 4.5
FIELDS = ("RSSI", "FREQ", "SNR")


# ----------------------------------------------------------------------------
# Model
# ----------------------------------------------------------------------------
def model_batch(job):
    rate, inputs = job
    model = demod.Demodulator(len(inputs), rate)
    for k in range(inputs.shape[1]):
        model.step(inputs[:, k])
    headers = []
    for frames in model.frames:
        headers.append([dict(timestamp=f["timestamp"], length=f["length"], crc_err=f["crc_err"],
                             freq=f["freq"] * FREQ_LSB_HZ, rssi=float(f["rssi"]), snr=f["snr"])
                        for f in frames])
    return headers


def model_headers(pool, built, workers):
    chans = built["chans"]
    rate = built["plans"][chans[0]].rate
    inputs = np.array([built["samples"][ch][0] + 1j * built["samples"][ch][1] for ch in chans])
    parts = np.array_split(np.arange(len(chans)), workers)
    results = pool.map(model_batch, [(rate, inputs[part]) for part in parts])
    headers = {}
    for part, result in zip(parts, results):
        for index, frames in zip(part, result):
            headers[chans[index]] = frames
    return headers


def design_headers(directory, chans):
    frames, _ = check_results.read_received(directory)
    headers = {ch: [] for ch in chans}
    for got in frames:
        headers.setdefault(got["ch"], []).append(dict(
            timestamp=got["timestamp"], length=got["length"], crc_err=got["crc_err"],
            freq=got["freq"] * FREQ_LSB_HZ, rssi=float(got["rssi"]), snr=got["snr"] * 0.25))
    return headers


# ----------------------------------------------------------------------------
# Scoring
# ----------------------------------------------------------------------------
def header_value(field, got):
    return got[field.lower()]


def score(built, headers, label):
    """Per case: sent, delivered, and per field the errors and the frames
    outside their bound."""
    cases = {}
    outside = []
    for record in built["records"]:
        ch = record["ch"]
        plan = built["plans"][ch]
        mode, esn0, length, side = plan.case
        key = (mode, esn0, length)
        entry = cases.setdefault(key, dict(sent=0, delivered=0, crc=0,
                                           errors={f: [] for f in FIELDS},
                                           outside={f: 0 for f in FIELDS},
                                           worst={f: None for f in FIELDS}))
        entry["sent"] += 1
        spb = 4 << record["rate"]
        best = None
        for got in headers.get(ch, []):
            delta = got["timestamp"] - record["sync_end"]
            if 0 <= delta <= MATCH_SYMBOLS * spb:
                if best is None or abs(delta - DELAY_SYMBOLS * spb) < \
                        abs(best["timestamp"] - record["sync_end"] - DELAY_SYMBOLS * spb):
                    best = got
        if best is None:
            continue
        entry["delivered"] += 1
        entry["crc"] += int(best["crc_err"])
        frame = record["frame"]
        for field, expected, low, high in scenarios_meta.header_bounds(
                frame.rate, record["length"], frame.level, frame.freq, plan.noise):
            if field == "SNR" and best["crc_err"] and \
                    best["length"] < check_results.SNR_LONG_BYTES <= record["length"]:
                low, high = low - check_results.SNR_SHORT_WIDEN_DB, \
                    high + check_results.SNR_SHORT_WIDEN_DB
            seen = header_value(field, best)
            error = seen - expected
            excess = max(low - seen, seen - high)
            entry["errors"][field].append(error)
            if excess > 0:
                entry["outside"][field] += 1
                outside.append("%s ch %d start %d side %+d freq %+.0f ppm %+.0f: %s expected "
                               "%.2f, bound %.2f to %.2f, seen %.2f, error %+.2f" % (
                                   label, ch, record["start"], side, frame.freq, frame.ppm,
                                   field, expected, low, high, seen, error))
            worst = entry["worst"][field]
            if worst is None or excess > worst:
                entry["worst"][field] = excess
    return cases, outside


def field_text(entry, field):
    errors = entry["errors"][field]
    if not errors:
        return "%-20s" % "-"
    return "%2d %+6.2f to %+6.2f " % (entry["outside"][field], min(errors), max(errors))


def report(title, cases, outside):
    print(title, flush=True)
    print("  Mode     Es/N0  Bytes  Sent  Out  CRC  " + "".join(
        "%-20s" % ("%s out, error" % f) for f in FIELDS))
    for key in sorted(cases, key=lambda k: (probe.MODES.index(k[0]), -k[1], k[2])):
        entry = cases[key]
        mode, esn0, length = key
        print("  %-8s %5.0f  %5d  %4d  %3d  %3d  %s" % (
            mode, esn0, length, entry["sent"], entry["delivered"], entry["crc"],
            "".join(field_text(entry, f) for f in FIELDS)), flush=True)
    for line in outside:
        print("    outside " + line, flush=True)


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def silence(name):
    """Registers the survey again with no neighbour on any channel."""
    build = gen_stimulus.SCENARIOS[name]

    def quiet(rng, args):
        scenario = build(rng, args)
        for plan in scenario["plans"].values():
            plan.adjacent = None
        return scenario
    gen_stimulus.SCENARIOS[name] = quiet


def survey_names():
    return [probe.survey_name(rate, other) for rate, other in probe.PAIRS]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--surveys", default="all",
                        help="comma-separated names such as nb_4k8_by_9k6, or all")
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--silent", action="store_true",
                        help="leave the neighbour out of the model's input")
    parser.add_argument("--design", nargs="+", metavar="DIR",
                        help="score the simulator's survey folders instead of the model")
    args = parser.parse_args()

    if args.design:
        for directory in args.design:
            expect = check_results.read_expect(directory)
            name, seed = expect["scenario"], int(expect["seed"])
            built = gen_stimulus.build(name, seed)
            headers = design_headers(directory, built["chans"])
            cases, outside = score(built, headers, "seed %d" % seed)
            report("design %s seed %d" % (name, seed), cases, outside)
        return

    names = survey_names() if args.surveys == "all" else args.surveys.split(",")
    seeds = [int(s) for s in args.seeds.split(",")]
    with Pool(args.workers) as pool:
        for name in names:
            if args.silent:
                silence(name + "_survey")
            for seed in seeds:
                built = gen_stimulus.build(name + "_survey", seed)
                headers = model_headers(pool, built, args.workers)
                cases, outside = score(built, headers, "seed %d" % seed)
                report("model %s_survey seed %d%s" % (
                    name, seed, ", neighbour left out" if args.silent else ""), cases, outside)


if __name__ == "__main__":
    main()
