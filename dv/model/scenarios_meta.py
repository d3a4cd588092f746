# ============================================================================
# scenarios_meta.py : header accuracy bounds and edge scenarios
# ============================================================================
"""Bounds of the measured header fields and the scenarios at the edges of
their conditions, registered by gen_stimulus.py.

header_lines() gives the expect.txt lines of every frame expected out:

    limit CH START_BEAT FIELD EXPECTED LOW HIGH

FIELD is RSSI (dBFS), FREQ (Hz) or SNR (dB). LOW and HIGH bound the header
value, and EXPECTED is the value at the input. A field without a line is not
specified for that frame. The scenario builders take the gen_stimulus module
as their kit, as in scenarios_acq.py.
"""

import math

import numpy as np

import channel

# ----------------------------------------------------------------------------
# Bounds of the interface datasheet, header accuracy
# ----------------------------------------------------------------------------
LEVEL_RANGE_DBFS = (-50.0, -10.0)      # burst power Ps
OCCUPIED_BAND = 1.25                   # in symbol rates, roll-off 0.25
QUANTIZATION_POWER = 2.0 / 12.0        # complex, of the 12-bit rounding
RSSI_TOL_DB = ((10.0, 2.0), (4.0, 3.0))    # least Es/N0 dB, bound in dB
RSSI_CLIPPED_MIN_DBFS = -12.0
RSSI_MAX_DBFS = 127.0
FREQ_TOL_RS = ((10.0, 0.02), (4.0, 0.04))   # least Eb/N0 dB, bound in Rs
SNR_RANGE_DB = (4.0, 20.0)
SNR_LONG_BYTES = 16
SNR_TOL_LONG_DB = (2.0, 2.0)           # below and above Es/N0
SNR_TOL_SHORT_DB = (5.0, 3.0)
SNR_HIGH_MIN_DB = 18.0
SNR_MAX_DB = 63.75
NEIGHBOUR_RISE_MAX_DB = 10.0           # above the burst
NEIGHBOUR_SPACING_MIN_HZ = 11000.0     # carrier to carrier
FIELDS = ("RSSI", "FREQ", "SNR")


def in_band_noise(noise, rate):
    """Input noise power in the occupied band, quantization included."""
    band = OCCUPIED_BAND * channel.BAUD[rate] / channel.SAMPLE_RATE
    return (noise + QUANTIZATION_POWER) * band


def esn0_db(level, noise, rate):
    """Es/N0 sent, from the noise of the channel plan alone. Rounded so that
    a scenario built for exactly 4 or 20 dB lands on its edge."""
    if noise <= 0.0:
        return math.inf
    density = noise / channel.SAMPLE_RATE
    value = channel.dbfs_power(level) / channel.BAUD[rate] / density
    return round(10.0 * math.log10(value), 6)


def neighbours_allowed(adjacent, level, freq):
    """True when no neighbour of the channel plan lies more than 10 dB above
    the burst or with its carrier less than 11 kHz from the burst's."""
    if adjacent is None:
        return True
    neighbours = [adjacent] if np.isscalar(adjacent[0]) else adjacent
    for _, neighbour_level, side, *offset in neighbours:
        carrier = side * channel.CHANNEL_SPACING + (offset[0] if offset else 0.0)
        # Rounded so that a neighbour built exactly 10 dB above stays allowed
        if round(neighbour_level - level, 6) > NEIGHBOUR_RISE_MAX_DB:
            return False
        if abs(carrier - freq) < NEIGHBOUR_SPACING_MIN_HZ:
            return False
    return True


def header_bounds(rate, length, level, freq, noise, adjacent=None):
    """(FIELD, expected, low, high) of each field specified for one frame."""
    bounds = []
    if not neighbours_allowed(adjacent, level, freq):
        return bounds
    esn0 = esn0_db(level, noise, rate)
    low_level, high_level = LEVEL_RANGE_DBFS
    in_range = low_level <= level <= high_level
    signal = channel.dbfs_power(level)
    rssi = 10.0 * math.log10((signal + in_band_noise(noise, rate)) / channel.dbfs_power(0.0))

    if in_range:
        for least, tol in RSSI_TOL_DB:
            if esn0 >= least:
                bounds.append(("RSSI", rssi, rssi - tol, rssi + tol))
                break
    elif level > high_level:
        bounds.append(("RSSI", rssi, RSSI_CLIPPED_MIN_DBFS, RSSI_MAX_DBFS))

    if in_range:
        for least, fraction in FREQ_TOL_RS:
            if esn0 >= least:
                tol = fraction * channel.BAUD[rate]
                bounds.append(("FREQ", freq, freq - tol, freq + tol))
                break

    low_snr, high_snr = SNR_RANGE_DB
    if in_range and low_snr <= esn0 <= high_snr:
        below, above = SNR_TOL_LONG_DB if length >= SNR_LONG_BYTES else SNR_TOL_SHORT_DB
        bounds.append(("SNR", esn0, esn0 - below, esn0 + above))
    elif in_range and esn0 > high_snr:
        quantized = 10.0 * math.log10(signal * channel.SAMPLE_RATE / channel.BAUD[rate]
                                      / (noise + QUANTIZATION_POWER))
        bounds.append(("SNR", quantized, SNR_HIGH_MIN_DB, SNR_MAX_DB))
    return bounds


def header_lines(built):
    lines = []
    for record in built["records"]:
        if record["absent"]:
            continue
        frame = record["frame"]
        plan = built["plans"][record["ch"]]
        for field, expected, low, high in header_bounds(frame.rate, record["length"],
                                                        frame.level, frame.freq, plan.noise,
                                                        plan.adjacent):
            # The datasheet states no SNR accuracy for a frame whose carrier
            # phase steps inside it.
            if field == "SNR" and frame.phase_steps:
                continue
            lines.append(("limit", "%d %d %s %.3f %.3f %.3f" % (
                record["ch"], record["start"], field, expected, low, high)))
    return lines


# ----------------------------------------------------------------------------
# Edge scenarios
# ----------------------------------------------------------------------------
CORNERS = ((2400.0, 100.0), (2400.0, -100.0), (-2400.0, 100.0), (-2400.0, -100.0))
SHORT_LONG = (0, 64)
NOISY_GAP = 30                         # squelch open between bursts
CLEAN_GAP = 160                        # beyond the search timeout


def level_edges(kit):
    """Bursts at the bottom and top of the level range at every rate."""
    def build(rng, args):
        plans = {}
        for rate in range(3):
            for side, level in enumerate(LEVEL_RANGE_DBFS):
                plan = kit.Plan(rate=rate, noise=kit.ebn0_noise(level, rate, 15.0))
                for length in SHORT_LONG:
                    plan.frames.append(kit.Frame(kit.random_payload(rng, length), rate=rate,
                                                 gap=NOISY_GAP, level=level))
                plans[2 * rate + side] = plan
        return dict(plans=plans, criterion="header")
    return build


def offset_edges(kit, rate):
    """The four corners of the carrier and clock offsets at 10 dB Eb/N0."""
    def build(rng, args):
        plans = {}
        for ch in range(8):
            level = float(rng.uniform(-35.0, -20.0))
            plan = kit.Plan(rate=rate, noise=kit.ebn0_noise(level, rate, 10.0))
            for index, length in enumerate((0, 64, 16)):
                freq, ppm = CORNERS[(ch + index) % 4]
                plan.frames.append(kit.Frame(kit.random_payload(rng, length), rate=rate,
                                             gap=NOISY_GAP, level=level, freq=freq, ppm=ppm))
            plans[ch] = plan
        return dict(plans=plans, criterion="header")
    return build


def snr_edge(kit, esn0, rates, channels, frames):
    """Shortest and longest frames alternating at one Es/N0."""
    def build(rng, args):
        plans = {}
        for ch in range(channels):
            rate = rates[ch % len(rates)]
            level = float(rng.uniform(-35.0, -20.0))
            plan = kit.Plan(rate=rate, noise=kit.ebn0_noise(level, rate, esn0))
            for index in range(frames):
                length = SHORT_LONG[(ch + index) % 2]
                plan.frames.append(kit.Frame(kit.random_payload(rng, length), rate=rate,
                                             gap=NOISY_GAP, level=level))
            plans[ch] = plan
        return dict(plans=plans, criterion="header")
    return build


def clipped(kit):
    """Bursts from 6 dB below to 3 dB above full scale, which clip."""
    def build(rng, args):
        plans = {}
        for ch, level in enumerate((-6.0, -3.0, 0.0, 3.0)):
            plan = kit.Plan()
            for index in range(2):
                plan.frames.append(kit.Frame(kit.random_payload(rng, 16),
                                             gap=CLEAN_GAP if index else 20, level=level))
            plans[ch] = plan
        return dict(plans=plans, criterion="exact")
    return build


def inverted(kit):
    """Inverted and upright bursts of zero carrier phase at every rate and
    at both edges of the level range."""
    def build(rng, args):
        plans = {}
        for rate in range(3):
            for side, level in enumerate(LEVEL_RANGE_DBFS):
                plan = kit.Plan(rate=rate)
                for index in range(2):
                    frame = kit.Frame(kit.random_payload(rng, 8), rate=rate,
                                      gap=CLEAN_GAP if index else 20, level=level,
                                      inverted=(index + side) % 2 == 0, phase=0.0)
                    plan.frames.append(frame)
                plans[2 * rate + side] = plan
        return dict(plans=plans, criterion="exact")
    return build


def scenarios(kit):
    table = {
        "header_level": level_edges(kit),
        "header_snr_4": snr_edge(kit, 4.0, (0,), 8, 6),
        "header_snr_20": snr_edge(kit, 20.0, (0, 1, 2), 6, 2),
        "header_clip": clipped(kit),
        "header_inverted": inverted(kit),
    }
    for rate in range(3):
        table["header_offset_%d" % rate] = offset_edges(kit, rate)
    return table
