#!/usr/bin/env python3
# ============================================================================
# check_results.py : score received frames against the frames sent
# ============================================================================
"""Compare DIR/received.txt with DIR/frames.txt under DIR/expect.txt.

received.txt holds one line per delivered frame,
    CH LEN CRC_ERR INV CLIP RATE FREQ RSSI SNR TIMESTAMP PAYLOAD_HEX
(decimal numbers, FREQ and RSSI signed, PAYLOAD_HEX bytes in order or -)
and one line per counter read at the end, COUNTER NAME CH VALUE.
Lines "limit CH START FIELD EXPECTED LOW HIGH" of expect.txt bound the
measured header fields. With --compare DIR_A DIR_B the received lines of the
compare channel are compared bit for bit instead.
"""

import argparse
import math
import os
import sys

import numpy as np
from scipy.special import erfc

MATCH_SYMBOLS = 9.0              # received timestamp search range after sync end
FREQ_LSB_HZ = 38400.0 / 65536.0
SNR_LSB_DB = 0.25
SNR_LONG_BYTES = 16                    # SNR bounds by LENGTH as delivered
SNR_SHORT_WIDEN_DB = (3.0, 1.0)        # below and above, long bound to short
FIELD_UNITS = {"RSSI": "dBFS", "FREQ": "Hz", "SNR": "dB"}
FLAGS = ("RATE", "LENGTH", "CRC_ERR", "INV", "CLIP")


def q_function(x):
    return 0.5 * erfc(x / math.sqrt(2.0))


def read_lines(path):
    if not os.path.exists(path):
        raise SystemExit("FAIL: missing %s" % path)
    with open(path) as handle:
        return [line.split() for line in handle if line.strip() and not line.startswith("#")]


def read_expect(directory):
    expect = {"counter": [], "absent": [], "clip": [], "inv": [], "limit": []}
    for fields in read_lines(os.path.join(directory, "expect.txt")):
        key, values = fields[0], fields[1:]
        if key in ("counter", "absent", "clip", "inv", "limit"):
            expect[key].append(values)
        else:
            expect[key] = " ".join(values)
    return expect


def read_sent(directory):
    sent = []
    for f in read_lines(os.path.join(directory, "frames.txt")):
        sent.append(dict(ch=int(f[0]), rate=int(f[1]), start=int(f[2]), length=int(f[3]),
                         crc_ok=f[4], inv=int(f[5]), sync_end=int(f[6]),
                         payload=b"" if f[7] == "-" else bytes.fromhex(f[7])))
    return sent


def read_received(directory):
    frames, counters, raw = [], {}, []
    for f in read_lines(os.path.join(directory, "received.txt")):
        if f[0] == "COUNTER":
            counters[(f[1], int(f[2], 0))] = int(f[3], 0)
            continue
        raw.append(" ".join(f))
        frames.append(dict(ch=int(f[0], 0), length=int(f[1], 0), crc_err=int(f[2], 0),
                           inv=int(f[3], 0), clip=int(f[4], 0), rate=int(f[5], 0),
                           freq=int(f[6], 0), rssi=int(f[7], 0), snr=int(f[8], 0),
                           timestamp=int(f[9], 0),
                           payload=b"" if len(f) < 11 or f[10] == "-" else bytes.fromhex(f[10]),
                           line=raw[-1]))
    return frames, counters


def beats_per_symbol(rate):
    return 4 << rate


def bit_errors(a, b):
    return int(np.unpackbits(np.frombuffer(bytes(x ^ y for x, y in zip(a, b)),
                                           dtype=np.uint8)).sum())


# ----------------------------------------------------------------------------
# Header fields
# ----------------------------------------------------------------------------

def header_value(field, got):
    if field == "RSSI":
        return float(got["rssi"])
    if field == "FREQ":
        return got["freq"] * FREQ_LSB_HZ
    return got["snr"] * SNR_LSB_DB


class FieldScore:
    """Checked and outside counts of one field, and its worst case, the one
    furthest beyond its bound or closest to it."""

    def __init__(self):
        self.checked = 0
        self.outside = []
        self.unbounded = 0
        self.worst = None

    def add(self, excess, text):
        self.checked += 1
        if excess > 0:
            self.outside.append(text)
        if self.worst is None or excess > self.worst[0]:
            self.worst = (excess, text)

    def line(self, field):
        if not self.checked:
            extra = ", %d frames outside the specified conditions" % self.unbounded \
                if self.unbounded else ""
            return "header %-9s not checked%s" % (field, extra)
        return "header %-9s %d checked, %d outside, worst %s" % (
            field, self.checked, len(self.outside), self.worst[1])


def score_header(frame, got, limits, scores, window):
    """Scores the measured fields and TIMESTAMP of one delivered frame."""
    where = "ch %d start %d" % frame["key"]
    for field, unit in FIELD_UNITS.items():
        bound = limits.get(frame["key"] + (field,))
        if bound is None:
            scores[field].unbounded += 1
            continue
        expected, low, high = bound
        # A long frame whose length byte arrived short is bounded as delivered
        if field == "SNR" and got["crc_err"] and \
                got["length"] < SNR_LONG_BYTES <= frame["length"]:
            low, high = low - SNR_SHORT_WIDEN_DB[0], high + SNR_SHORT_WIDEN_DB[1]
        seen = header_value(field, got)
        excess = max(low - seen, seen - high)
        scale = 9600.0 / (1 << frame["rate"]) if field == "FREQ" else 1.0
        scores[field].add(excess / scale, "%s: expected %.2f, bound %.2f to %.2f %s, seen %.2f, "
                          "error %+.2f %s" % (where, expected, low, high, unit, seen,
                                              seen - expected, unit))
    low, high = window
    symbols = (got["timestamp"] - frame["sync_end"]) / beats_per_symbol(frame["rate"])
    centre = (low + high) / 2.0
    scores["TIMESTAMP"].add(abs(symbols - centre) - (high - low) / 2.0,
                            "%s: %.2f symbols after the last sync symbol, bound %.1f to %.1f"
                            % (where, symbols, low, high))


def score_flag(scores, field, frame, expected, seen):
    scores[field].add(0 if expected == seen else 1, "ch %d start %d: expected %d seen %d" % (
        frame["key"] + (expected, seen)))


# ----------------------------------------------------------------------------
# Scoring
# ----------------------------------------------------------------------------

def check(directory):
    expect = read_expect(directory)
    sent = read_sent(directory)
    received, counters = read_received(directory)
    criterion = expect["criterion"]
    absent = {(int(ch), int(start)) for ch, start in expect["absent"]}
    clip = {(int(ch), int(start)): int(v) for ch, start, v in expect["clip"]}
    inv = {(int(ch), int(start)): int(v) for ch, start, v in expect["inv"]}
    limits = {(int(ch), int(start), field): (float(e), float(lo), float(hi))
              for ch, start, field, e, lo, hi in expect["limit"]}
    low, high = (float(x) for x in expect["timestamp_window_symbols"].split())
    scores = {field: FieldScore() for field in list(FIELD_UNITS) + ["TIMESTAMP"] + list(FLAGS)}
    failures = []

    for frame in sent:
        frame["key"] = (frame["ch"], frame["start"])
        frame["absent"] = frame["key"] in absent
        frame["matches"] = []

    extra = []
    for got in received:
        best = None
        for frame in sent:
            spb = beats_per_symbol(frame["rate"])
            delta = got["timestamp"] - frame["sync_end"]
            if frame["ch"] == got["ch"] and 0 <= delta <= MATCH_SYMBOLS * spb:
                if best is None or abs(delta - 4.5 * spb) < abs(best[0] - 4.5 * spb):
                    best = (delta, frame)
        if best is None:
            extra.append(got)
        else:
            best[1]["matches"].append(got)

    expected = [f for f in sent if not f["absent"]]
    delivered = [f for f in expected if f["matches"]]
    missed = [f for f in expected if not f["matches"]]
    duplicated = [f for f in sent if len(f["matches"]) > 1]
    unwanted = [f for f in sent if f["absent"] and f["matches"]]

    corrupted, header_errors, stamp_errors = [], [], []
    errors = bits = length_errors = 0
    for frame in delivered:
        got = frame["matches"][0]
        spb = beats_per_symbol(frame["rate"])
        delta = got["timestamp"] - frame["sync_end"]
        if not (low * spb - 1 <= delta <= high * spb + 1):
            stamp_errors.append((frame, delta))
        score_header(frame, got, limits, scores, (low, high))
        wrong = []
        exact_payload = got["length"] == frame["length"] and got["payload"] == frame["payload"]
        score_flag(scores, "RATE", frame, frame["rate"], got["rate"])
        if criterion == "exact" or not got["crc_err"]:
            score_flag(scores, "LENGTH", frame, frame["length"], got["length"])
        if frame["key"] in inv and (criterion == "exact" or not got["crc_err"]):
            score_flag(scores, "INV", frame, inv[frame["key"]], got["inv"])
        if frame["key"] in clip:
            score_flag(scores, "CLIP", frame, clip[frame["key"]], got["clip"])
        if criterion == "exact" or frame["crc_ok"] == "0" or not exact_payload:
            score_flag(scores, "CRC_ERR", frame,
                       int(frame["crc_ok"] == "0" or not exact_payload), got["crc_err"])
        if got["rate"] != frame["rate"]:
            wrong.append("RATE")
        if frame["key"] in inv and got["inv"] != inv[frame["key"]]:
            wrong.append("INV")
        if frame["key"] in clip and got["clip"] != clip[frame["key"]]:
            wrong.append("CLIP")
        if frame["crc_ok"] == "0" and not got["crc_err"]:
            wrong.append("CRC_ERR")
        if wrong:
            header_errors.append((frame, wrong))
        if got["length"] != frame["length"] or len(got["payload"]) != got["length"]:
            length_errors += 1
            if not got["crc_err"]:
                corrupted.append(frame)
            continue
        count = bit_errors(got["payload"], frame["payload"])
        errors += count
        bits += 8 * frame["length"]
        if frame["crc_ok"] == "1" and not got["crc_err"] and count:
            corrupted.append(frame)
        if frame["crc_ok"] == "1" and got["crc_err"] and criterion == "exact":
            corrupted.append(frame)

    print("scenario %s seed %s" % (expect["scenario"], expect["seed"]))
    print("  frames sent %d, expected %d, delivered %d, missed %d, duplicated %d, "
          "corrupted %d, unexpected %d, delivered though absent %d" % (
              len(sent), len(expected), len(delivered), len(missed), len(duplicated),
              len(corrupted), len(extra), len(unwanted)))
    acquisition = len(delivered) / len(expected) if expected else 1.0
    print("  acquisition %.4f (%d of %d)" % (acquisition, len(delivered), len(expected)))
    ber = errors / bits if bits else float("nan")
    print("  payload bits %d, bit errors %d, BER %.3e, length errors %d" % (
        bits, errors, ber, length_errors))
    if "ebn0_db" in expect:
        ebn0 = float(expect["ebn0_db"])
        print("  Eb/N0 %.1f dB: Q(sqrt(2 Eb/N0)) %.3e, limit %s" % (
            ebn0, q_function(math.sqrt(2 * 10 ** (ebn0 / 10))), expect["ber_limit"]))
    for field, score in scores.items():
        print("  " + score.line(field))

    if criterion in ("exact", "deliver"):
        for frame in missed:
            failures.append("missed ch %d start %d" % frame["key"])
    for frame in duplicated:
        failures.append("duplicated ch %d start %d" % frame["key"])
    for frame in unwanted:
        failures.append("delivered though expected absent ch %d start %d" % frame["key"])
    for frame in corrupted:
        failures.append("corrupted ch %d start %d" % frame["key"])
    for field in FIELD_UNITS:
        for text in scores[field].outside:
            failures.append("header %s outside its bound, %s" % (field, text))
    if delivered and criterion != "false_start" and not limits:
        failures.append("no header bounds (limit lines) in expect.txt")
    if criterion == "header":
        for ch in sorted({f["ch"] for f in expected}):
            if not any(f["ch"] == ch for f in delivered):
                failures.append("no frame delivered on ch %d for the header checks" % ch)
    if criterion in ("exact", "deliver", "acq", "header"):
        for got in extra:
            failures.append("unexpected frame: %s" % got["line"][:60])
    for frame, wrong in header_errors:
        failures.append("header %s wrong ch %d start %d" % (",".join(wrong), *frame["key"]))
    for frame, delta in stamp_errors:
        failures.append("TIMESTAMP %d beats after sync end ch %d start %d" % (delta, *frame["key"]))

    for name, ch, value in expect["counter"]:
        got = counters.get((name, int(ch)))
        if name == "ABT_CNT" and got is not None:
            got = sum((got >> shift) & 0xFF for shift in (0, 8, 16, 24))
        if got is None:
            failures.append("counter %s ch %s not read" % (name, ch))
        elif got != int(value):
            failures.append("counter %s ch %s is %d, expected %s" % (name, ch, got, value))

    if criterion == "ber":
        limit = float(expect["ber_limit"])
        sent_bits = sum(8 * f["length"] for f in expected)
        if bits < sent_bits / 2:
            failures.append("BER measured on %d of %d bits" % (bits, sent_bits))
        elif not ber <= limit:
            failures.append("BER %.3e above limit %.3e" % (ber, limit))
    if criterion == "acq":
        target = float(expect["acq_target"])
        if acquisition < target:
            failures.append("acquisition %.4f below %.2f" % (acquisition, target))
    if criterion == "false_start":
        limit = float(expect["false_start_limit"])
        for item in expect["noise_symbols"].split(","):
            ch, symbols = (int(x) for x in item.split(":"))
            word = counters.get(("ABT_CNT", ch))
            if word is None:
                failures.append("counter ABT_CNT ch %d not read" % ch)
                continue
            aborted = sum((word >> shift) & 0xFF for shift in (0, 8, 16, 24))
            starts = aborted + sum(1 for got in received if got["ch"] == ch)
            rate = starts * 1e5 / symbols
            print("  ch %d: %d false starts in %d symbols, %.2f per 100,000" % (
                ch, starts, symbols, rate))
            if rate > limit:
                failures.append("ch %d false starts %.2f per 100,000 symbols" % (ch, rate))

    for text in failures[:20]:
        print("  FAIL " + text)
    if len(failures) > 20:
        print("  FAIL ... %d more" % (len(failures) - 20))
    print("  %s" % ("FAIL" if failures else "PASS"))
    return not failures


def compare(dir_a, dir_b):
    ch = int(read_expect(dir_a).get("compare_channel", "5"))
    lines = []
    for directory in (dir_a, dir_b):
        frames, _ = read_received(directory)
        lines.append([f["line"] for f in frames if f["ch"] == ch])
    same = lines[0] == lines[1] and len(lines[0]) > 0
    print("channel %d: %d and %d frames, %s" % (
        ch, len(lines[0]), len(lines[1]), "identical" if same else "DIFFERENT"))
    for a, b in zip(lines[0], lines[1]):
        if a != b:
            print("  %s\n  %s" % (a, b))
            break
    print("  %s" % ("PASS" if same else "FAIL"))
    return same


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("directory", nargs="?")
    parser.add_argument("--compare", nargs=2, metavar="DIR")
    args = parser.parse_args()
    if args.compare:
        ok = compare(*args.compare)
    elif args.directory:
        ok = check(args.directory)
    else:
        parser.error("give DIR or --compare DIR_A DIR_B")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
