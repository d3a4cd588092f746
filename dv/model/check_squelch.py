#!/usr/bin/env python3
# ============================================================================
# check_squelch.py : squelch state seen in STATUS against the channel plan
# ============================================================================
"""Score DIR with the result checker, then STATUS.SQ_OPEN of channels 0 to 3.

The testbench prints STATUS of channels 0 to 3 every N cycles when run with
+status_every=N. A channel that carries frames must read SQ_OPEN from two
symbols after the first preamble symbol of each frame to its last CRC
symbol. A channel without frames must never read it.
"""

import argparse
import os
import re
import sys

import check_results

SLOT_CYCLES = 16
MONITORED = 4
SQ_OPEN_BIT = 2
SETTLE_SYMBOLS = 2
MIN_SAMPLES = 10

STATUS_LINE = re.compile(r"\[cycle (\d+)\] channel (\d+) STATUS 0x([0-9a-fA-F]{8})")
END_LINE = re.compile(r"\[cycle (\d+)\] source: (\d+) beats sent")


def read_expect(directory):
    values = {}
    with open(os.path.join(directory, "expect.txt")) as handle:
        for line in handle:
            words = line.split()
            if words:
                values.setdefault(words[0], " ".join(words[1:]))
    return values


def read_windows(directory):
    """Channel beat windows in which each channel must read SQ_OPEN."""
    windows = {}
    with open(os.path.join(directory, "frames.txt")) as handle:
        for line in handle:
            f = line.split()
            ch, rate, start, length, sync_end = (int(f[0]), int(f[1]), int(f[2]), int(f[3]),
                                                 int(f[6]))
            spb = 4 << rate
            end = sync_end + (8 + 8 * length + 16) * spb
            windows.setdefault(ch, []).append((start + SETTLE_SYMBOLS * spb, end))
    return windows


def read_samples(directory, count):
    """(channel, channel beat, STATUS) of every printed STATUS."""
    with open(os.path.join(directory, "sim.log"), errors="replace") as handle:
        text = handle.read()
    ends = END_LINE.findall(text)
    if not ends:
        raise SystemExit("FAIL: no end of stimulus in sim.log")
    end_cycle, beats = int(ends[-1][0]), int(ends[-1][1])
    samples = []
    for cycle, ch, word in STATUS_LINE.findall(text):
        beat = beats - 1 - (end_cycle - int(cycle)) // SLOT_CYCLES
        if 0 <= beat < beats:
            samples.append((int(ch), beat // count, int(word, 16)))
    return samples


def check(directory):
    expect = read_expect(directory)
    chans = [int(ch) for ch in expect["channels"].split(",")]
    windows = read_windows(directory)
    samples = read_samples(directory, len(chans))
    failures = []
    print("scenario %s seed %s" % (expect["scenario"], expect["seed"]))
    for ch in [c for c in chans if c < MONITORED]:
        seen = [(beat, word) for c, beat, word in samples if c == ch]
        opened = sum((word >> SQ_OPEN_BIT) & 1 for _, word in seen)
        rssi = [((word >> 8) & 0xFF) - (((word >> 8) & 0x80) << 1) for _, word in seen]
        text = "rssi %d to %d dBFS" % (min(rssi), max(rssi)) if rssi else "no samples"
        if ch in windows:
            inside = [(beat, word) for beat, word in seen
                      if any(low <= beat <= high for low, high in windows[ch])]
            shut = [beat for beat, word in inside if not (word >> SQ_OPEN_BIT) & 1]
            print("  ch %d bursts: %d samples in bursts, %d with SQ_OPEN low, %s" % (
                ch, len(inside), len(shut), text))
            for low, high in windows[ch]:
                if not any(low <= beat <= high for beat, _ in inside):
                    failures.append("ch %d no STATUS sample in beats %d to %d" % (ch, low, high))
            for beat in shut[:5]:
                failures.append("ch %d SQ_OPEN low at channel beat %d inside a burst" % (ch, beat))
        else:
            print("  ch %d noise: %d samples, %d with SQ_OPEN high, %s" % (
                ch, len(seen), opened, text))
            if len(seen) < MIN_SAMPLES:
                failures.append("ch %d only %d STATUS samples" % (ch, len(seen)))
            for beat, word in [(b, w) for b, w in seen if (w >> SQ_OPEN_BIT) & 1][:5]:
                failures.append("ch %d SQ_OPEN high at channel beat %d on noise" % (ch, beat))
    for text in failures:
        print("  FAIL " + text)
    print("  %s" % ("FAIL" if failures else "PASS"))
    return not failures


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("directory")
    args = parser.parse_args()
    frames_ok = check_results.check(args.directory)
    status_ok = check(args.directory)
    sys.exit(0 if frames_ok and status_ok else 1)


if __name__ == "__main__":
    main()
