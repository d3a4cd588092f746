#!/usr/bin/env python3
# ============================================================================
# check_slip.py : ABT_CNT.SLIP against the expected or modelled slips
# ============================================================================
"""Score DIR with the result checker, then ABT_CNT.SLIP of every channel.

The expect line "slips CH:N,..." gives the SLIP count of every channel (0
for all when it is missing). With "slips model" the floating-point model
runs on the same input, the slips it finds against the phase sent and the
slips it flags are reported, and the SLIP aborts of the design must be
within SLIP_TOLERANCE of the frames that the model aborts as a slip. The
frames themselves are then not scored, because the error rate is the
subject of other tests.
"""

import argparse
import os
import sys

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
import numpy as np

import airframe
import channel
import check_results
import demod
import gen_stimulus
import slip_model

FIELDS = (("LENGTH", 0), ("TIMEOUT", 8), ("SLIP", 16), ("CLEAR", 24))
SLIP_TOLERANCE = 1


def read_slips(directory, expect):
    _, counters = check_results.read_received(directory)
    slips, failures = {}, []
    for ch in (int(x) for x in expect["channels"].split(",")):
        word = counters.get(("ABT_CNT", ch))
        if word is None:
            failures.append("ABT_CNT ch %d not read" % ch)
            continue
        fields = {name: (word >> shift) & 0xFF for name, shift in FIELDS}
        print("  ch %2d ABT_CNT %s" % (ch, ", ".join(
            "%s %d" % (name, fields[name]) for name, _ in FIELDS)))
        slips[ch] = fields["SLIP"]
    return slips, failures


def model_slips(expect):
    """Frames of the scenario through the model: true slips, flags, SLIP aborts."""
    built = gen_stimulus.build(expect["scenario"], int(expect["seed"]))
    chans = built["chans"]
    rates = {built["plans"][ch].rate for ch in chans}
    assert len(rates) == 1, "one rate per model run"
    rate = rates.pop()
    inputs = np.array([built["samples"][ch][0] + 1j * built["samples"][ch][1] for ch in chans])
    model = demod.Demodulator(len(chans), rate, options=dict(frame_aborts=False))
    model.trace = []
    for k in range(inputs.shape[1]):
        model.step(inputs[:, k])
    rows = slip_model.traces(model, len(chans))
    spb = channel.SAMPLE_RATE / channel.BAUD[rate]
    trials = []
    for record in built["records"]:
        rank = chans.index(record["ch"])
        frame = dict(sync_end=record["sync_end"], symbols=airframe.frame_symbols(record["payload"]))
        trials.append(slip_model.score_trial(rows[rank], model.events[rank], frame, spb, "both"))
    return slip_model.summarise(trials)


def check(directory):
    expect = check_results.read_expect(directory)
    print("scenario %s seed %s" % (expect["scenario"], expect["seed"]))
    slips, failures = read_slips(directory, expect)
    mode = expect.get("slips", "")
    if mode == "model":
        result = model_slips(expect)
        total = sum(slips.values())
        aborted = result["slip"] + result["false"]
        print("  model: %d frames scored, %d with a true slip (%d slips), %d aborted as SLIP "
              "(%d of them false), %d TIMEOUT after a slip, %d not acquired" % (
                  result["frames"], result["slipped"], result["slips"], aborted,
                  result["false"], result["timeout"], result["missed"]))
        print("  design: %d SLIP aborts" % total)
        if abs(total - aborted) > SLIP_TOLERANCE:
            failures.append("%d SLIP aborts against %d in the model" % (total, aborted))
    else:
        wanted = dict((int(a), int(b)) for a, b in
                      (item.split(":") for item in mode.split(",") if item))
        for ch, value in sorted(slips.items()):
            if value != wanted.get(ch, 0):
                failures.append("ch %d ABT_CNT.SLIP is %d, expected %d" % (
                    ch, value, wanted.get(ch, 0)))

    for text in failures:
        print("  FAIL " + text)
    print("  %s" % ("FAIL" if failures else "PASS"))
    return not failures, mode == "model"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("directory")
    args = parser.parse_args()
    slip_ok, modelled = check(args.directory)
    frames_ok = modelled or check_results.check(args.directory)
    sys.exit(0 if frames_ok and slip_ok else 1)


if __name__ == "__main__":
    main()
