#!/usr/bin/env python3
# ============================================================================
# check_slip.py : frames and ABT_CNT fields after carrier phase steps
# ============================================================================
"""Score DIR with the result checker, then ABT_CNT.SLIP of every channel.

A carrier phase step is followed by a quarter turn at most and is never a
cycle slip, so ABT_CNT.SLIP must read 0 on every channel of the folder.
"""

import argparse
import os
import sys

import check_results

FIELDS = (("LENGTH", 0), ("TIMEOUT", 8), ("SLIP", 16), ("CLEAR", 24))


def check(directory):
    expect = check_results.read_expect(directory)
    _, counters = check_results.read_received(directory)
    failures = []
    print("scenario %s seed %s" % (expect["scenario"], expect["seed"]))

    for ch in (int(x) for x in expect["channels"].split(",")):
        word = counters.get(("ABT_CNT", ch))
        if word is None:
            failures.append("ABT_CNT ch %d not read" % ch)
            continue
        fields = {name: (word >> shift) & 0xFF for name, shift in FIELDS}
        print("  ch %2d ABT_CNT %s" % (ch, ", ".join(
            "%s %d" % (name, fields[name]) for name, _ in FIELDS)))
        if fields["SLIP"]:
            failures.append("ch %d ABT_CNT.SLIP is %d, expected 0" % (ch, fields["SLIP"]))

    for text in failures:
        print("  FAIL " + text)
    print("  %s" % ("FAIL" if failures else "PASS"))
    return not failures


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("directory")
    args = parser.parse_args()
    frames_ok = check_results.check(args.directory)
    slip_ok = check(args.directory)
    sys.exit(0 if frames_ok and slip_ok else 1)


if __name__ == "__main__":
    main()
