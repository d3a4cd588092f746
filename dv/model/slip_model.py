#!/usr/bin/env python3
# ============================================================================
# slip_model.py : cycle slips of the model against the true phase
# ============================================================================

import argparse
import os

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")
import re
import time
from multiprocessing import Pool

import numpy as np

import airframe
import channel
import demod
import run_model
from run_model import RATE_NAMES, spread

DOC = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "doc",
                   "demodulator.rst")
SECTION_TITLE = "10.6 Cycle slips"
MAKE_TARGET = "make slip-model"
WORKERS = 3
LEVEL = -25.0
PAYLOAD = 32
NOISE_PAYLOAD = 64
STEP_EBN0 = 10.0

# Smoothing of the true phase error and the hysteresis of its half-turn bins
TRUTH_SPAN = 8
TRUTH_HYSTERESIS = 0.7
# A detection counts for a true slip from this many symbols before it
EARLY = 8

# Frequency steps in units of the symbol rate, at STEP_EBN0
STEPS = (0.01, 0.015, 0.02, 0.03, 0.05, 0.08)
# Frequency pulse of the slip_ramp scenario: two turns over 48 symbols
RAMP = (720.0, 48)


# ----------------------------------------------------------------------------
# Trials
# ----------------------------------------------------------------------------

def step_symbol():
    """Symbol of the payload's middle, where every disturbance starts."""
    return airframe.SYNC_END_SYMBOL + 1 + 8 + 4 * PAYLOAD


def make_trials(rate, count, ebn0, disturbance, seed, length=PAYLOAD):
    """One burst per channel after a random stretch of noise.

    disturbance is None, ("step", f) with f in symbol rates, held to the end
    of the burst, or ("pulse", degrees, symbols), a phase turned in linearly.
    """
    rng = np.random.default_rng(seed)
    baud = channel.BAUD[rate]
    spb = channel.SAMPLE_RATE / baud
    bursts, sent = [], []
    for trial in range(count):
        freq, ppm = spread(rng, trial)
        payload = rng.integers(0, 256, length, dtype=np.uint8).tobytes()
        period = channel.samples_per_symbol(baud, ppm)
        start = (rng.integers(16, 100) + channel.PULSE_SPAN) * spb + rng.uniform(0, spb)
        symbols = airframe.frame_symbols(payload)
        burst = channel.Burst(symbols, baud, start, LEVEL, freq, ppm, rng.uniform(0, 2 * np.pi))
        at = step_symbol()
        if disturbance is not None and disturbance[0] == "step":
            sign = 1.0 if trial % 2 == 0 else -1.0
            span = len(symbols) - at + 2 * channel.PULSE_SPAN
            burst.phase_steps.append((at, sign * 2 * np.pi * disturbance[1] * span, span))
        elif disturbance is not None:
            sign = 1.0 if trial % 2 == 0 else -1.0
            burst.phase_steps.append((at, sign * np.radians(disturbance[1]), disturbance[2]))
        bursts.append(burst)
        sent.append(dict(payload=payload, symbols=symbols,
                         sync_end=start + airframe.SYNC_END_SYMBOL * period))
    n = int(max(b.end() for b in bursts) + 24 * spb)
    noise = channel.noise_power(LEVEL, baud, ebn0)
    inputs = np.empty((count, n), dtype=complex)
    for trial, burst in enumerate(bursts):
        i, q, _ = channel.synthesize(n, [burst], rng, noise)
        inputs[trial] = i + 1j * q
    return inputs, sent


def traces(model, count):
    """Per channel: beat, received symbol, loop phase, decision and flags."""
    rows = [[] for _ in range(count)]
    for beat, index, received, phase, decision, jumped, turned, locked, track in model.trace:
        for k, ch in enumerate(index):
            rows[ch].append((beat, received[k], phase[k], decision[k], bool(jumped[k]),
                             bool(turned[k]), bool(locked[k]), bool(track[k])))
    return rows


def true_slips(error):
    """Symbols at which the smoothed true phase error enters another half turn."""
    kernel = np.ones(TRUTH_SPAN) / TRUTH_SPAN
    smooth = np.convolve(np.exp(1j * error), kernel, mode="same")
    unwrapped = np.unwrap(np.angle(smooth))
    slips = []
    level = 0
    crossed = 0
    for j, value in enumerate(unwrapped):
        if abs(value - level * np.pi) < 0.5 * np.pi:
            crossed = j
        if abs(value - level * np.pi) > TRUTH_HYSTERESIS * np.pi:
            level = int(np.round(value / np.pi))
            slips.append(crossed + 1)
    return slips


def score_trial(rows, events, frame, spb, detector):
    """True slips, detections and the lock timeout of the one frame."""
    found = [beat for name, beat in events
             if name == "start" and 0 <= beat - frame["sync_end"] <= 9 * spb]
    if not found:
        return None
    origin = [row[0] for row in rows].index(found[0])
    symbols = frame["symbols"]
    last = min(len(rows), origin + len(symbols) - airframe.SYNC_END_SYMBOL)
    picked = rows[origin + 1:last]
    sent = symbols[airframe.SYNC_END_SYMBOL + 1:airframe.SYNC_END_SYMBOL + 1 + len(picked)]
    received = np.array([row[1] for row in picked])
    phase = np.array([row[2] for row in picked])
    decisions = np.array([row[3] for row in picked])
    agree = np.mean(decisions[:32] == sent[:32])
    if 0.2 < agree < 0.8:
        return None
    polarity = 1.0 if agree > 0.5 else -1.0
    error = np.angle(received * np.exp(-1j * phase) * sent * polarity)
    slips = true_slips(error)
    flags = [j for j, row in enumerate(picked) if row[7] and (
        (row[4] and detector != "turn") or (row[5] and detector != "phase"))]
    locked = np.array([row[6] for row in picked])
    timeout = None
    run = 0
    for j, value in enumerate(locked):
        run = 0 if value else run + 1
        if run >= 16:
            timeout = j
            break
    return dict(slips=slips, flags=flags, timeout=timeout, symbols=len(picked))


def measure_batch(job):
    rate, count, ebn0, disturbance, seed, detector = job
    length = PAYLOAD if disturbance is not None else NOISE_PAYLOAD
    inputs, sent = make_trials(rate, count, ebn0, disturbance, seed, length)
    model = demod.Demodulator(count, rate, options=dict(frame_aborts=False,
                                                         slip_detector=detector))
    model.trace = []
    for k in range(inputs.shape[1]):
        model.step(inputs[:, k])
    spb = channel.SAMPLE_RATE / channel.BAUD[rate]
    rows = traces(model, count)
    return [score_trial(rows[trial], model.events[trial], sent[trial], spb, detector)
            for trial in range(count)]


def summarise(trials):
    """Outcome of every frame with and without a true slip.

    A frame ends at its first flag (SLIP) or at its lock timeout (TIMEOUT),
    whichever comes first, or runs to its end. A flag more than EARLY
    symbols before the first true slip is a false detection.
    """
    result = dict(frames=0, slipped=0, slips=0, slip=0, timeout=0, end=0, false=0,
                  clean_timeout=0, delay=[], missed=0)
    for trial in trials:
        if trial is None:
            result["missed"] += 1
            continue
        result["frames"] += 1
        slips, flags, timeout = trial["slips"], trial["flags"], trial["timeout"]
        result["slips"] += len(slips)
        if timeout is not None:
            flags = [f for f in flags if f < timeout]
        if not slips:
            result["false"] += int(bool(flags))
            result["clean_timeout"] += int(not flags and timeout is not None)
            continue
        result["slipped"] += 1
        if flags and flags[0] < slips[0] - EARLY:
            result["false"] += 1
        elif flags:
            result["slip"] += 1
            result["delay"].append(flags[0] - slips[0])
        elif timeout is not None:
            result["timeout"] += 1
        else:
            result["end"] += 1
    return result


def measure(pool, rate, count, ebn0, disturbance, seed, detector, batch=50):
    jobs = [(rate, min(batch, count - first), ebn0, disturbance, seed + first, detector)
            for first in range(0, count, batch)]
    trials = []
    for part in pool.map(measure_batch, jobs):
        trials += part
    return summarise(trials)


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def delay_text(result):
    if not result["delay"]:
        return "-"
    return "%d / %d" % (np.median(result["delay"]), max(result["delay"]))


def row_text(label, rate, result):
    return "%-18s %s kbaud: %d frames, %d with a true slip (%d slips): %d SLIP, %d TIMEOUT, " \
           "%d to the end, delay %s symbols; without a slip %d SLIP, %d TIMEOUT; %d not " \
           "found" % (label, RATE_NAMES[rate], result["frames"], result["slipped"],
                      result["slips"], result["slip"], result["timeout"], result["end"],
                      delay_text(result), result["false"], result["clean_timeout"],
                      result["missed"])


def case_name(label, ebn0):
    if label.startswith("Step"):
        return "Step %s Rs" % label.split()[1].rstrip("0")
    if label.startswith("Ramp"):
        return "Two turns in 48"
    return "None, %d dB" % ebn0


def section_text(rows, args):
    header = ["Disturbance", "Rate", "Frames", "Slipped", "SLIP", "TIMEOUT", "Delay",
              "False SLIP", "Clean TIMEOUT"]
    body = []
    for label, rate, ebn0, result in rows:
        body.append([case_name(label, ebn0), RATE_NAMES[rate], str(result["frames"]),
                     str(result["slipped"]), str(result["slip"]), str(result["timeout"]),
                     delay_text(result), str(result["false"]), str(result["clean_timeout"])])
    false = {}
    for label, rate, ebn0, result in rows:
        if label.startswith("Noise"):
            entry = false.setdefault(ebn0, [0, 0])
            entry[0] += result["false"]
            entry[1] += result["frames"]
    text = (SECTION_TITLE + "\n" + "-" * len(SECTION_TITLE) + "\n\n")
    text += run_model_wrap(
        "The model was run with the aborts of the frame synchronizer turned off, so that "
        "every frame runs to its end, and the true phase error of every symbol after sync "
        "found was taken from the symbol sent. The error is averaged over %d symbols, and a "
        "true slip is counted where the average enters another half turn by more than %.1f "
        "of a half turn. A frame then ends at its first slip flag (SLIP) or after 16 symbols "
        "without lock (TIMEOUT), whichever comes first, and a flag more than %d symbols "
        "before the first true slip is a false SLIP. Steps and the ramp start in the middle "
        "of a %d-byte payload at %.0f dB Eb/N0, half of them up and half down, with the "
        "offsets of section 10.1. The runs without a disturbance use %d-byte payloads. "
        "Delay is the median and the largest number of symbols from the first true slip to "
        "the flag. Every figure in this section was measured by ``%s``." % (
            TRUTH_SPAN, TRUTH_HYSTERESIS, EARLY, PAYLOAD, STEP_EBN0, NOISE_PAYLOAD,
            MAKE_TARGET)) + "\n\n"
    text += "The outcome of every frame is listed below.\n\n"
    text += run_model.table(header, body) + "\n"
    text += outcome_text(rows)
    parts = ["%d of %d frames at %d dB" % (value[0], value[1], ebn0)
             for ebn0, value in sorted(false.items())]
    if parts:
        noisy = [(label, result) for label, _, _, result in rows if label.startswith("Noise")]
        slipped = sum(result["slipped"] for _, result in noisy)
        lost = sum(result["timeout"] for _, result in noisy)
        text += "\n" + run_model_wrap(
            "Without a disturbance a false SLIP was raised on %s. %d of the %d frames that "
            "slipped on noise alone lost the loop and ended in TIMEOUT." % (
                ", ".join(parts), lost, slipped)) + "\n"
    return text


def span_text(values, unit=""):
    low, high = min(values), max(values)
    return ("%s%s" % (low, unit)) if low == high else ("%s to %s%s" % (low, high, unit))


def outcome_text(rows):
    """Sentences on the steps that always slip, follow without a slip, or sometimes slip."""
    steps = {}
    for label, rate, ebn0, result in rows:
        if not label.startswith("Noise"):
            steps.setdefault(case_name(label, ebn0), []).append(result)
    always = [name for name, results in steps.items()
              if all(r["slip"] == r["frames"] for r in results)]
    clean = [name for name, results in steps.items()
             if all(r["slipped"] == 0 for r in results) and any(r["clean_timeout"] for r in results)]
    partial = [name for name, results in steps.items()
               if name not in always and any(r["slipped"] for r in results)]
    sentences = []
    if always:
        sentences.append("Every frame of %s slipped and was aborted as SLIP before the lock "
                         "timeout." % ", ".join(always))
    for name in clean:
        shares = [round(100.0 * r["clean_timeout"] / r["frames"]) for r in steps[name]]
        sentences.append("%s does not slip, but the phase error stays near 45 degrees for "
                         "tens of symbols while the integrator of the PLL catches up, so the "
                         "lock is lost and %s of these frames, which would decode, end in "
                         "TIMEOUT." % (name, span_text(shares, " %")))
    for name in partial:
        results = steps[name]
        sentences.append("At %s the slower slips come after the lock timeout in %s of %s "
                         "slipped frames, and %s of the frames without a true slip were "
                         "flagged." % (name.replace("Step ", ""),
                                       span_text([r["timeout"] for r in results]),
                                       span_text([r["slipped"] for r in results]),
                                       span_text([r["false"] for r in results])))
    return run_model_wrap(" ".join(sentences)) + "\n" if sentences else ""


def run_model_wrap(text):
    return run_model.wrap(text)


def write_section(rows, args):
    with open(DOC) as handle:
        doc = handle.read()
    text = section_text(rows, args)
    match = re.search(r"^%s\n-+\n" % re.escape(SECTION_TITLE), doc, re.M)
    if match:
        following = re.search(r"^\d+(\.\d+)* .*\n[-=]+\n", doc[match.end():], re.M)
        end = match.end() + following.start() if following else len(doc)
        doc = doc[:match.start()] + text + ("\n" if following else "") + doc[end:]
    else:
        doc = doc.rstrip("\n") + "\n\n" + text
    with open(DOC, "w") as handle:
        handle.write(doc)


def main():
    parser = argparse.ArgumentParser(description="Cycle slips of the model, true and detected")
    parser.add_argument("--frames", type=int, default=100, help="frames per disturbance and rate")
    parser.add_argument("--noise-frames", type=int, default=400,
                        help="frames per rate and Eb/N0 without a disturbance")
    parser.add_argument("--detector", default="both", choices=["phase", "turn", "both"])
    parser.add_argument("--rates", default="0,1,2")
    parser.add_argument("--only", default="", help="regular expression on the case label")
    parser.add_argument("--write-doc", action="store_true", help="rewrite the slip section")
    args = parser.parse_args()
    start = time.time()
    pool = Pool(WORKERS)
    rates = [int(r) for r in args.rates.split(",")]
    cases = [("Step %.3f Rs" % f, ("step", f), STEP_EBN0, args.frames) for f in STEPS]
    cases.append(("Ramp 2 turns / 48", ("pulse",) + RAMP, STEP_EBN0, args.frames))
    cases += [("Noise %d dB" % e, None, float(e), args.noise_frames) for e in (4, 5, 6, 10)]
    rows = []
    for label, disturbance, ebn0, count in cases:
        if args.only and not re.search(args.only, label):
            continue
        for rate in rates:
            result = measure(pool, rate, count, ebn0, disturbance, 700 + 10 * rate,
                             args.detector)
            rows.append((label, rate, ebn0, result))
            print(row_text(label, rate, result) + "  [%.0f s]" % (time.time() - start),
                  flush=True)
    pool.close()
    if args.write_doc:
        write_section(rows, args)


if __name__ == "__main__":
    main()
