#!/usr/bin/env python3
# ============================================================================
# check_handoff.py : model handoff against the bursts sent
# ============================================================================
"""Every burst of the test must be detected by the model on its own channel,
after its first chip and before the channel's next burst, within one half
chip of the aligned code phase and one bin of its carrier."""

import os
import sys

PHASES = 128
PHASE_TOLERANCE = 1
BIN_TOLERANCE = 1


def read_rows(path):
    with open(path) as handle:
        return [[float(w) if "." in w else int(w) for w in line.split()]
                for line in handle if line.strip()]


def main():
    folder = sys.argv[1]
    truth = read_rows(os.path.join(folder, "truth.txt"))
    detections = read_rows(os.path.join(folder, "detections.txt"))
    failures = 0
    for index, (channel, start, phase, bin_, snr) in enumerate(truth):
        later = [t[1] for t in truth if t[0] == channel and t[1] > start]
        end = min(later) if later else None
        found = [d for d in detections if d[1] == channel and d[2] >= start
                 and (end is None or d[2] < end)]
        if not found:
            print(f"channel {channel} burst at {start} ({snr} dB): no detection")
            failures += 1
            continue
        det = found[0]
        phase_error = (det[3] - phase + PHASES // 2) % PHASES - PHASES // 2
        bin_error = det[4] - bin_
        ok = abs(phase_error) <= PHASE_TOLERANCE and abs(bin_error) <= BIN_TOLERANCE
        print(f"channel {channel} burst at {start} ({snr} dB): handoff phase {det[3]} "
              f"(aligned {phase}), bin {det[4]} (carrier {bin_}), {det[6]} looks, "
              f"{det[2] - start} beats after the first chip {'ok' if ok else 'WRONG'}")
        failures += 0 if ok else 1
    if not truth:
        print("no burst in the test")
        failures += 1
    print(f"{len(truth) - failures} of {len(truth)} handoffs correct")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
