# ============================================================================
# scenarios_ds_header.py : Mintaka-DS header SNR with blanked impulses
# ============================================================================
"""Scenarios of the Mintaka-DS header-bound tests, registered by
scenarios_ds.py with the scenarios_ds module as their kit."""

import numpy as np

import ds_channel

# ----------------------------------------------------------------------------
# Conditions
# ----------------------------------------------------------------------------
IMPULSE_LENGTH = 32
IMPULSE_COUNT = 4
IMPULSE_BEATS = 6
IMPULSE_RISE_DB = 30.0           # impulse power over Ps
IMPULSE_ESN0_DB = 15.0
IMPULSE_LEVELS = (-40.0, -36.0)  # the impulse peak stays below full scale
IMPULSE_FIRST_BYTE = 2
IMPULSE_SPACING = 2.0            # least symbols between impulse starts
IMPULSE_GAP = 2.0

PAYLOAD_FIRST = ds_channel.SYNC_END_SYMBOL + 1 + 8


def payload_symbols(rng, length, count):
    """Impulse starts in symbols, each in the payload from its third byte on,
    drawn again until they lie apart."""
    first = PAYLOAD_FIRST + 8 * IMPULSE_FIRST_BYTE
    last = PAYLOAD_FIRST + 8 * length
    while True:
        starts = sorted(float(x) for x in rng.uniform(first, last, count))
        if all(b - a >= IMPULSE_SPACING for a, b in zip(starts, starts[1:])):
            return starts


def impulse_snr(kit, channels, frames):
    """32-byte frames at 15 dB Es/N0, four 6-beat impulses 30 dB above Ps in
    each payload, I and Q of each impulse beat of equal size."""
    def build(rng, args):
        plans = {}
        for ch in range(channels):
            level = float(rng.uniform(*IMPULSE_LEVELS))
            plan = kit.Plan(code=(7 * ch + 2) % 16,
                            noise_dbfs=level - float(ds_channel.signal_dbfs(IMPULSE_ESN0_DB, 0.0)))
            plan.lead = float(rng.uniform(1.0, 3.0))
            for index in range(frames):
                freq, ppm = kit.random_offsets(rng)
                burst = kit.Burst(kit.payload(rng, IMPULSE_LENGTH), code=plan.code,
                                  gap=IMPULSE_GAP, level=level, freq=freq, ppm=ppm,
                                  offset=float(rng.uniform(0, 4)))
                for symbol in payload_symbols(rng, IMPULSE_LENGTH, IMPULSE_COUNT):
                    burst.impulses.append((symbol, IMPULSE_BEATS, level + IMPULSE_RISE_DB,
                                           "square"))
                plan.bursts.append(burst)
            plans[ch] = plan
        scenario = kit.Scenario(plans, "deliver")
        kit.zero_counts(scenario, plans, ("OVR_CNT", "ABT_CNT"))
        return scenario
    return build


def scenarios(kit):
    return {
        "hdr_impulse_snr": impulse_snr(kit, 2, 8),
    }
