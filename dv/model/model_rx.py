#!/usr/bin/env python3
# ============================================================================
# model_rx.py : reference model run on a stimulus directory
# ============================================================================
"""Decode DIR/beats.hex with the reference model into DIR/received.txt.

Only the channel writes before the first beat are applied, so scenarios with
writes in mid-run are not modelled. With --frequency-known the carrier word
is held at zero, which suits scenarios without carrier offset. The output
serves to check the stimulus and the checker against each other; the model
is not bit-exact, so it is no reference for the RTL's header fields.
"""

import argparse
import os

import numpy as np

import demod


def read_beats(directory):
    rows = np.loadtxt(os.path.join(directory, "beats.hex"), dtype=str, ndmin=2)
    channels = np.array([int(x, 16) for x in rows[:, 1]])
    data = np.array([int(x, 16) for x in rows[:, 2]])
    i = data & 0xFFF
    q = (data >> 16) & 0xFFF
    samples = np.where(i >= 2048, i - 4096, i) + 1j * np.where(q >= 2048, q - 4096, q)
    return channels, samples


def read_config(directory):
    config = {}
    with open(os.path.join(directory, "config.txt")) as handle:
        for line in handle:
            beat, address, value = line.split()
            address, value = int(address, 16), int(value, 16)
            if beat == "0" and address >= 0x1000 and (address - 0x1000) % 32 == 0:
                config[(address - 0x1000) // 32] = value
    return config


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("directory")
    parser.add_argument("--frequency-known", action="store_true")
    args = parser.parse_args()
    channels, samples = read_beats(args.directory)
    config = read_config(args.directory)
    options = dict(freq_preset=0.0) if args.frequency_known else {}
    lines = []
    for rate in (0, 1, 2):
        group = [ch for ch in sorted(config) if (config[ch] >> 1) & 3 == rate and config[ch] & 1]
        if not group:
            continue
        streams = [samples[channels == ch] for ch in group]
        length = min(len(s) for s in streams)
        inputs = np.array([s[:length] for s in streams])
        params = [dict(sq_level=(config[ch] >> 8) & 0xFF) for ch in group]
        model = demod.Demodulator(len(group), rate, params=params[0], options=options)
        for k in range(length):
            model.step(inputs[:, k])
        for index, ch in enumerate(group):
            for f in model.frames[index]:
                lines.append("%d %d %d %d 0 %d %d %d %d %d %s" % (
                    ch, f["length"], f["crc_err"], f["inverted"], rate,
                    int(round(f["freq"])), f["rssi"], int(round(4 * f["snr"])),
                    f["timestamp"], f["payload"].hex() or "-"))
    with open(os.path.join(args.directory, "received.txt"), "w") as handle:
        handle.write("".join(line + "\n" for line in lines))
    print("%d frames" % len(lines))


if __name__ == "__main__":
    main()
