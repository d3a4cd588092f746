#!/usr/bin/env python3
# ============================================================================
# check_ds_results.py : Mintaka-DS frames and counters against the bursts sent
# ============================================================================
"""Score DIR/received.txt against DIR/truth.json.

received.txt holds one line per delivered frame,
    CH LEN CRC_ERR INV CLIP CODE FREQ RSSI SNR TIMESTAMP PAYLOAD_HEX EPOCH
(FREQ and RSSI signed, PAYLOAD_HEX bytes in order or -, EPOCH the number of
resets before the frame) and one line per register read at the end,
COUNTER NAME CH VALUE. Every mismatch is printed as a short case.
"""

import argparse
import json
import math
import os
import sys

import numpy as np
from scipy.special import erfc

FREQ_LSB_HZ = 38400.0 / 65536.0
SNR_LSB_DB = 0.25
NEAR_BEATS = 1024                # search range for a stamp outside its bound
ABT_FIELDS = ("LENGTH", "TIMEOUT", "SLIP", "CLEAR")


def q_function(x):
    return 0.5 * erfc(x / math.sqrt(2.0))


# ----------------------------------------------------------------------------
# Files
# ----------------------------------------------------------------------------
def read_truth(directory):
    path = os.path.join(directory, "truth.json")
    if not os.path.exists(path):
        raise SystemExit("FAIL: missing %s" % path)
    with open(path) as handle:
        return json.load(handle)


def read_received(directory):
    path = os.path.join(directory, "received.txt")
    if not os.path.exists(path):
        raise SystemExit("FAIL: missing %s" % path)
    frames, counters = [], {}
    with open(path) as handle:
        for number, line in enumerate(handle):
            f = line.split()
            if not f or f[0].startswith("#"):
                continue
            if f[0] == "COUNTER":
                counters[(f[1], int(f[2], 0))] = int(f[3], 0)
                continue
            frames.append(dict(
                ch=int(f[0]), length=int(f[1]), crc_err=int(f[2]), inv=int(f[3]),
                clip=int(f[4]), code=int(f[5]), freq=int(f[6]), rssi=int(f[7]),
                snr=int(f[8]), timestamp=int(f[9]),
                payload=b"" if f[10] == "-" else bytes.fromhex(f[10]),
                epoch=int(f[11]) if len(f) > 11 else 0, order=len(frames)))
    return frames, counters


def bit_errors(a, b):
    return int(np.unpackbits(np.frombuffer(bytes(x ^ y for x, y in zip(a, b)),
                                           dtype=np.uint8)).sum())


def abt_fields(word):
    return {name: (word >> (8 * k)) & 0xFF for k, name in enumerate(ABT_FIELDS)}


# ----------------------------------------------------------------------------
# Scoring
# ----------------------------------------------------------------------------
class Score:
    def __init__(self, truth):
        self.seed = truth["seed"]
        self.failures = []
        self.fields = {}

    def fail(self, ch, frame, field, expected, seen):
        self.failures.append("seed %s channel %s frame %s %s: expected %s, seen %s" % (
            self.seed, ch, frame, field, expected, seen))

    def field(self, name, excess, text):
        entry = self.fields.setdefault(name, dict(checked=0, outside=0, worst=None))
        entry["checked"] += 1
        entry["outside"] += excess > 0
        if entry["worst"] is None or excess > entry["worst"][0]:
            entry["worst"] = (excess, text)


def frame_name(frame):
    return "%d (start %d%s)" % (frame["index"], round(frame["start"]),
                                ", after reset" if frame["epoch"] else "")


def match(truth, received, score):
    """Pairs each delivered frame with the burst whose stamp window holds it."""
    low, high = truth["timestamp_window"]
    free = set(truth.get("free_channels") or [])
    frames = truth["frames"]
    per_channel = {}
    for frame in frames:
        frame["index"] = len(per_channel.setdefault((frame["ch"], frame["epoch"]), []))
        per_channel[(frame["ch"], frame["epoch"])].append(frame)
        frame["matches"] = []
    extra = []
    for got in received:
        if got["ch"] in free:
            continue
        candidates = per_channel.get((got["ch"], got["epoch"]), [])
        inside = [f for f in candidates if low <= got["timestamp"] - f["sync_end"] <= high]
        if inside:
            inside[0]["matches"].append(got)
            continue
        near = [f for f in candidates if abs(got["timestamp"] - f["sync_end"]) <= NEAR_BEATS]
        if near:
            best = min(near, key=lambda f: abs(got["timestamp"] - f["sync_end"]))
            score.fail(got["ch"], frame_name(best), "TIMESTAMP",
                       "%d to %d" % (best["sync_end"] + low, best["sync_end"] + high),
                       got["timestamp"])
            best["matches"].append(got)
            continue
        extra.append(got)
    return extra


def compare_frame(truth, frame, got, score):
    """Flags, payload and measured fields of one delivered frame."""
    name = frame_name(frame)
    ch = frame["ch"]
    criterion = truth["criterion"]
    sent = bytes.fromhex(frame["payload"]) if frame["payload"] else b""
    exact_payload = got["length"] == frame["length"] and got["payload"] == sent
    noisy = criterion in ("ber", "acq", "false_start")

    def flag(field, expected, seen):
        score.field(field, 0 if expected == seen else 1, "channel %d frame %s: expected %d seen %d"
                    % (ch, name, expected, seen))
        if expected != seen:
            score.fail(ch, name, field, expected, seen)

    flag("CODE", frame["code"], got["code"])
    if len(got["payload"]) != got["length"]:
        score.fail(ch, name, "payload bytes for LENGTH %d" % got["length"], got["length"],
                   len(got["payload"]))
    if not noisy or not got["crc_err"]:
        flag("LENGTH", frame["length"], got["length"])
        if not exact_payload:
            score.fail(ch, name, "payload", frame["payload"] or "-", got["payload"].hex() or "-")
    if not noisy:
        flag("CRC_ERR", int(frame["crc_ok"] == "0"), got["crc_err"])
    elif frame["crc_ok"] == "0" or not exact_payload:
        flag("CRC_ERR", 1, got["crc_err"])
    if frame["clip"] is not None:
        flag("CLIP", frame["clip"], got["clip"])

    low, high = truth["timestamp_window"]
    delta = got["timestamp"] - frame["sync_end"]
    score.field("TIMESTAMP", max(low - delta, delta - high), "channel %d frame %s: %d beats "
                "after the last sync beat, bound %d to %d" % (ch, name, delta, low, high))

    seen = dict(RSSI=float(got["rssi"]), FREQ=got["freq"] * FREQ_LSB_HZ,
                SNR=got["snr"] * SNR_LSB_DB)
    units = dict(RSSI="dBFS", FREQ="Hz", SNR="dB")
    for field, (expected, lower, upper) in frame["limits"].items():
        value = seen[field]
        excess = max(lower - value, value - upper)
        text = "channel %d frame %s: input %.2f %s, bound %.2f to %.2f, seen %.2f" % (
            ch, name, expected, units[field], lower, upper, value)
        score.field(field, excess, text)
        if excess > 0:
            score.fail(ch, name, field, "%.2f to %.2f %s" % (lower, upper, units[field]),
                       "%.2f" % value)


def check(directory):
    truth = read_truth(directory)
    received, counters = read_received(directory)
    score = Score(truth)
    criterion = truth["criterion"]
    channels = truth["channels"]
    free = set(truth.get("free_channels") or [])
    last_epoch = 1 if truth.get("reset") else 0

    extra = match(truth, received, score)
    frames = truth["frames"]
    expected = [f for f in frames if not f["absent"]]
    delivered = [f for f in expected if f["matches"]]
    missed = [f for f in expected if not f["matches"]]

    for frame in frames:
        if len(frame["matches"]) > 1:
            score.fail(frame["ch"], frame_name(frame), "deliveries", 1, len(frame["matches"]))
        if frame["absent"] and frame["matches"]:
            score.fail(frame["ch"], frame_name(frame), "output (%s)" % frame["reason"], "none",
                       "delivered")
        if not frame["absent"] and frame["matches"]:
            compare_frame(truth, frame, frame["matches"][0], score)
    if criterion in ("exact", "deliver"):
        for frame in missed:
            score.fail(frame["ch"], frame_name(frame), "deliveries", 1, 0)
    for got in extra:
        score.fail(got["ch"], "none", "frame at TIMESTAMP %d" % got["timestamp"], "none",
                   "LENGTH %d CRC_ERR %d" % (got["length"], got["crc_err"]))

    # Figures
    errors = bits = 0
    for frame in delivered:
        got = frame["matches"][0]
        sent = bytes.fromhex(frame["payload"]) if frame["payload"] else b""
        if got["length"] == frame["length"] and len(got["payload"]) == len(sent):
            errors += bit_errors(got["payload"], sent)
            bits += 8 * len(sent)
    acquisition = len(delivered) / len(expected) if expected else 1.0
    ber = errors / bits if bits else float("nan")
    print("scenario %s seed %s, criterion %s" % (truth["scenario"], truth["seed"], criterion))
    print("  bursts %d, expected %d, delivered %d, missed %d, unexpected %d" % (
        len(frames), len(expected), len(delivered), len(missed), len(extra)))
    kinds = sorted({f["kind"] for f in expected})
    for kind in kinds:
        group = [f for f in expected if f["kind"] == kind]
        print("  acquisition %-12s %.4f (%d of %d)" % (
            kind, sum(1 for f in group if f["matches"]) / len(group),
            sum(1 for f in group if f["matches"]), len(group)))
    print("  acquisition %.4f (%d of %d)" % (acquisition, len(delivered), len(expected)))
    print("  payload bits %d, bit errors %d, BER %.3e" % (bits, errors, ber))
    if truth.get("ebn0") is not None:
        print("  Eb/N0 %.1f dB: Q(sqrt(2 Eb/N0)) %.3e, limit (1 dB) %.3e" % (
            truth["ebn0"], truth["ber_theory"], truth["ber_limit"]))
    # INVERTED has no bound, either polarity being a correct lock
    print("  INVERTED in %d of %d delivered frames" % (
        sum(1 for f in delivered if f["matches"][0]["inv"]), len(delivered)))
    for name in ("RSSI", "FREQ", "SNR", "TIMESTAMP", "CODE", "LENGTH", "CRC_ERR", "CLIP"):
        entry = score.fields.get(name)
        if entry is None:
            print("  header %-9s not checked" % name)
        else:
            print("  header %-9s %d checked, %d outside, worst %s" % (
                name, entry["checked"], entry["outside"], entry["worst"][1]))

    check_counters(truth, received, counters, score, last_epoch, free)

    if criterion == "ber":
        if bits < truth["min_bits"]:
            score.fail("all", "all", "payload bits measured", ">= %d" % truth["min_bits"], bits)
        elif not ber <= truth["ber_limit"]:
            score.fail("all", "all", "BER", "<= %.3e" % truth["ber_limit"], "%.3e" % ber)
    if criterion == "acq" and acquisition < truth["acq_target"]:
        score.fail("all", "all", "acquisition", ">= %.2f" % truth["acq_target"],
                   "%.4f" % acquisition)
    if criterion == "false_start":
        for ch, symbols in truth["noise_symbols"].items():
            ch = int(ch)
            starts = false_starts(truth, received, counters, ch)
            if starts is None:
                score.fail(ch, "none", "counters for the false starts", "read", "missing")
                continue
            rate = starts * 1e5 / symbols
            print("  channel %d: %d false frame starts in %d symbol times, %.2f per 100,000, "
                  "NOSYNC_CNT %s" % (ch, starts, symbols, rate,
                                     counters.get(("NOSYNC_CNT", ch), "?")))
            if rate > truth["false_start_limit"] and symbols >= 100000:
                score.fail(ch, "none", "false frame starts per 100,000 symbols",
                           "<= %.1f" % truth["false_start_limit"], "%.2f" % rate)
            elif starts > 0 and symbols < 100000:
                # Fewer symbols than the target's span: any start exceeds a
                # rate of one per 100,000
                score.fail(ch, "none", "false frame starts in %d symbols" % symbols, 0, starts)

    for text in score.failures[:40]:
        print("  FAIL " + text)
    if len(score.failures) > 40:
        print("  FAIL ... %d more" % (len(score.failures) - 40))
    print("  %s" % ("FAIL" if score.failures else "PASS"))
    return not score.failures


def false_starts(truth, received, counters, ch):
    word = counters.get(("ABT_CNT", ch))
    crc = counters.get(("CRC_CNT", ch))
    ovr = counters.get(("OVR_CNT", ch))
    if word is None or crc is None or ovr is None:
        return None
    starts = sum(abt_fields(word).values()) + sum(1 for got in received if got["ch"] == ch)
    if truth["crc_drop"][str(ch)]:
        starts += crc
    return starts + ovr


def check_counters(truth, received, counters, score, last_epoch, free):
    def value(name, ch=-1):
        return counters.get((name, ch))

    channels = truth["channels"]
    input_overrun = {ch for _, _, ch in truth.get("fast_runs", [])}
    for name, ch, expected in truth["counters"]:
        seen = value(name, ch)
        if seen is None:
            score.fail(ch, "none", name, expected, "not read")
        elif seen != expected:
            score.fail(ch, "none", name, "0x%x" % expected, "0x%x" % seen)
    for name, ch, low, high in truth["ranges"]:
        seen = value(name, ch)
        if seen is None or not low <= seen <= high:
            score.fail(ch, "none", name, "%d to %d" % (low, high), seen)

    # Totals of the last epoch
    last = [got for got in received if got["epoch"] == last_epoch]
    if value("FRAMES_OUT") is None:
        score.fail("all", "none", "FRAMES_OUT", len(last), "not read")
        return
    if value("FRAMES_OUT") != len(last):
        score.fail("all", "none", "FRAMES_OUT", len(last), value("FRAMES_OUT"))
    if value("LEVELS") != 0:
        score.fail("all", "none", "LEVELS after drain", 0, value("LEVELS"))
    lost = 0
    status = 0
    for ch in channels:
        crc, ovr, abt = value("CRC_CNT", ch), value("OVR_CNT", ch), value("ABT_CNT", ch)
        if None in (crc, ovr, abt):
            score.fail(ch, "none", "counters", "read", "missing")
            continue
        flagged = sum(1 for got in last if got["ch"] == ch and got["crc_err"])
        delivered = sum(1 for got in last if got["ch"] == ch)
        drop = truth["crc_drop"][str(ch)]
        if not drop and crc != flagged:
            score.fail(ch, "none", "CRC_CNT against frames delivered with CRC_ERR", flagged, crc)
        lost += sum(abt_fields(abt).values()) + (crc if drop else 0)
        if ch not in input_overrun:
            lost += ovr
        pend = [(value(name + "_PEND%d" % (ch // 32)) or 0) >> (ch % 32) & 1
                for name in ("FRAME", "CRC", "OVR")]
        wanted = [int(delivered > 0), int(crc > 0), int(ovr > 0)]
        for source, (want, seen) in zip(("FRAME_PEND", "CRC_PEND", "OVR_PEND"),
                                        zip(wanted, pend)):
            if want != seen:
                score.fail(ch, "none", source + " bit", want, seen)
        status |= wanted[0] | wanted[1] << 1 | wanted[2] << 2
        print("  channel %d: CRC_CNT %d OVR_CNT %d ABT_CNT %s NOSYNC_CNT %s" % (
            ch, crc, ovr, abt_fields(abt), value("NOSYNC_CNT", ch)))
    if value("FRAMES_LOST") != lost:
        score.fail("all", "none", "FRAMES_LOST", lost, value("FRAMES_LOST"))
    if value("IRQ_STATUS") != status:
        score.fail("all", "none", "IRQ_STATUS", status, value("IRQ_STATUS"))
    enable = value("IRQ_ENABLE") or 0
    if value("IRQ") is not None and value("IRQ") != int(bool(status & enable)):
        score.fail("all", "none", "irq", int(bool(status & enable)), value("IRQ"))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("directory")
    args = parser.parse_args()
    sys.exit(0 if check(args.directory) else 1)


if __name__ == "__main__":
    main()
