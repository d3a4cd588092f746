# ============================================================================
# scenarios_header_bounds.py : header SNR and RSSI against their bounds
# ============================================================================
"""Scenarios of the header-bound tests, registered by gen_stimulus.py with
the gen_stimulus module as their kit, as in scenarios_acq.py.

Each family has a survey scenario over many channels, run outside the suite
to find frames whose header falls outside a bound, and listed scenarios that
rerun the picked channels of one survey seed alone. A channel draws its plan
from its own generator and every channel of a family has the same fixed
length, so a channel sees the same input whichever channels run beside it,
and the listed test must run with the seed of its survey.
"""

import numpy as np

import airframe
import channel

# ----------------------------------------------------------------------------
# Conditions
# ----------------------------------------------------------------------------
FIRST_SYMBOL = 40                # centre of the first preamble symbol
OFFSET_HZ = 2400.0
OFFSET_PPM = 100.0

IMPULSE_FRAMES = 8
IMPULSE_LENGTH = 32
IMPULSE_GAP = 30
IMPULSE_SYMBOLS = 3120           # channel length, holds the eight frames
IMPULSE_COUNT = 4
IMPULSE_BEATS = 6
IMPULSE_RISE_DB = 30.0           # impulse power over Ps
IMPULSE_ESN0_DB = 15.0
IMPULSE_LEVELS = (-35.0, -32.0)  # the impulse peak stays below full scale
IMPULSE_FIRST_BYTE = 2
IMPULSE_SPACING = 2              # least symbols between impulse starts

SHORT_LENGTHS = (0, 4)
SHORT_GAPS = (20.0, 60.0)
SHORT_LEVELS = (-40.0, -20.0)
SHORT_SYMBOLS = 2400
SHORT_ESN0_DB = {4: (4.0, 4.5), 20: (19.5, 20.0)}

RSSI_RATE = 1
RSSI_LENGTH = 4
RSSI_LEVELS = (-40.0, -25.0)
RSSI_ESN0_DB = (4.0, 4.5)

NEIGHBOUR_FRAMES = 4
NEIGHBOUR_LENGTH = 4
NEIGHBOUR_LEADS = (16.0, 200.0)  # noise symbols ahead of each frame
NEIGHBOUR_LEVELS = (-35.0, -20.0)
NEIGHBOUR_EBN0_DB = 10.0
NEIGHBOUR_RISE_DB = 10.0
NEIGHBOUR_SYMBOLS = 1360

PAYLOAD_FIRST = airframe.SYNC_END_SYMBOL + 1 + 8
RATE_NAMES = {0: "9k6", 1: "4k8", 2: "2k4"}


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
def channel_draws(args, ch):
    return np.random.default_rng([args.seed, ch, 3])


def random_offsets(draw):
    return float(draw.uniform(-OFFSET_HZ, OFFSET_HZ)), float(draw.uniform(-OFFSET_PPM, OFFSET_PPM))


def first_gap(index, gap):
    return FIRST_SYMBOL - channel.PULSE_SPAN if index == 0 else gap


def fill(plan, symbols, make, count=None):
    """Adds the frames of make(index) that end within the channel's length
    of symbols, its tail included, at most count of them. Returns the length
    in beats."""
    samples = channel.SAMPLE_RATE / channel.BAUD[plan.rate]
    limit = (symbols - plan.tail) * samples
    position = 0.0
    while count is None or len(plan.frames) < count:
        frame = make(len(plan.frames))
        period = channel.samples_per_symbol(channel.BAUD[frame.rate], frame.ppm)
        sent = len(airframe.frame_symbols(frame.payload, length=frame.length))
        end = position + frame.gap * samples + (sent - 1 + 2 * channel.PULSE_SPAN) * period
        if end > limit:
            break
        plan.frames.append(frame)
        position = end
    if count is not None and len(plan.frames) < count:
        raise ValueError("%d of %d frames fit in %d symbols" % (len(plan.frames), count, symbols))
    return int(symbols * samples)


def payload_symbols(draw, length, count):
    """Impulse starts, each at the centre of a payload symbol from the third
    byte on. They are drawn again until no two overlap or touch, so that
    every impulse is blanked on its own and none clips."""
    first = PAYLOAD_FIRST + 8 * IMPULSE_FIRST_BYTE
    last = PAYLOAD_FIRST + 8 * length
    while True:
        starts = sorted(int(x) for x in draw.integers(first, last, count))
        if all(b - a >= IMPULSE_SPACING for a, b in zip(starts, starts[1:])):
            return starts


def no_aborts(plans):
    return [("ABT_CNT", ch, 0) for ch in sorted(plans)]


# ----------------------------------------------------------------------------
# Blanked impulses in the payload
# ----------------------------------------------------------------------------
def impulse_snr(kit, channels):
    """Eight 32-byte frames at 9.6 kbaud and 15 dB Es/N0, four 6-beat
    impulses 30 dB above Ps in each payload."""
    def build(rng, args):
        plans = {}
        length = 0
        for ch in channels:
            draw = channel_draws(args, ch)
            level = float(draw.uniform(*IMPULSE_LEVELS))
            plan = kit.Plan(noise=kit.ebn0_noise(level, 0, IMPULSE_ESN0_DB))

            def make(index):
                freq, ppm = random_offsets(draw)
                frame = kit.Frame(kit.random_payload(draw, IMPULSE_LENGTH),
                                  gap=first_gap(index, IMPULSE_GAP), level=level, freq=freq,
                                  ppm=ppm)
                for symbol in payload_symbols(draw, IMPULSE_LENGTH, IMPULSE_COUNT):
                    frame.impulses.append((symbol, IMPULSE_BEATS, level + IMPULSE_RISE_DB,
                                           "square"))
                return frame

            length = fill(plan, IMPULSE_SYMBOLS, make, IMPULSE_FRAMES)
            plans[ch] = plan
        return dict(plans=plans, criterion="deliver", counters=no_aborts(plans),
                    beats_per_channel=length)
    return build


# ----------------------------------------------------------------------------
# Short frames and low Es/N0
# ----------------------------------------------------------------------------
def short_frames(kit, rate, esn0_range, levels, lengths, channels):
    """Frames of random length over lengths at one rate, one Ps over levels
    and one Es/N0 over esn0_range per channel."""
    def build(rng, args):
        plans = {}
        length = 0
        for ch in channels:
            draw = channel_draws(args, ch)
            level = float(draw.uniform(*levels))
            esn0 = float(draw.uniform(*esn0_range))
            plan = kit.Plan(rate=rate, noise=kit.ebn0_noise(level, rate, esn0))

            def make(index):
                freq, ppm = random_offsets(draw)
                size = int(draw.integers(lengths[0], lengths[1] + 1))
                gap = first_gap(index, float(draw.uniform(*SHORT_GAPS)))
                return kit.Frame(kit.random_payload(draw, size), rate=rate, gap=gap,
                                 level=level, freq=freq, ppm=ppm)

            length = fill(plan, SHORT_SYMBOLS, make)
            plans[ch] = plan
        return dict(plans=plans, criterion="header", beats_per_channel=length)
    return build


def short_snr(kit, rate, esn0_db, channels):
    return short_frames(kit, rate, SHORT_ESN0_DB[esn0_db], SHORT_LEVELS, SHORT_LENGTHS,
                        channels)


def low_rssi(kit, channels):
    return short_frames(kit, RSSI_RATE, RSSI_ESN0_DB, RSSI_LEVELS, (RSSI_LENGTH, RSSI_LENGTH),
                        channels)


# ----------------------------------------------------------------------------
# Strong neighbour
# ----------------------------------------------------------------------------
def strong_neighbour(kit, channels):
    """Four 4-byte frames at 9.6 kbaud and 10 dB Eb/N0 without offsets, a
    9.6 kbaud neighbour 10 dB above the burst 12.5 kHz away, above on even
    channels and below on odd ones."""
    def build(rng, args):
        plans = {}
        length = 0
        for ch in channels:
            draw = channel_draws(args, ch)
            level = float(draw.uniform(*NEIGHBOUR_LEVELS))
            plan = kit.Plan(noise=kit.ebn0_noise(level, 0, NEIGHBOUR_EBN0_DB))
            plan.adjacent = (channel.BAUD[0], level + NEIGHBOUR_RISE_DB, 1 if ch % 2 == 0 else -1)

            def make(index):
                return kit.Frame(kit.random_payload(draw, NEIGHBOUR_LENGTH),
                                 gap=float(draw.uniform(*NEIGHBOUR_LEADS)), level=level)

            length = fill(plan, NEIGHBOUR_SYMBOLS, make, NEIGHBOUR_FRAMES)
            plans[ch] = plan
        return dict(plans=plans, criterion="header", beats_per_channel=length)
    return build


# ----------------------------------------------------------------------------
# Registration
# ----------------------------------------------------------------------------
SURVEY_CHANNELS = {"impulse": 48, "short_0": 64, "short_1": 32, "short_2": 16, "rssi": 32,
                   "neighbour": 128}

# Channels picked from one survey seed, which the listed test must run with
PICKED = {
    "hdr_impulse_snr": ("hdr_impulse_snr", (7,)),
    "hdr_snr_9k6_4db": ("hdr_snr_9k6_4db", (51,)),
    "hdr_snr_4k8_4db": ("hdr_snr_4k8_4db", (7,)),
    "hdr_snr_4k8_20db": ("hdr_snr_4k8_20db", (26,)),
    "hdr_snr_2k4_4db": ("hdr_snr_2k4_4db", (3,)),
    "hdr_snr_9k6_20db": ("hdr_snr_9k6_20db", (57,)),
    "hdr_snr_2k4_20db": ("hdr_snr_2k4_20db", (7,)),
    "hdr_rssi_4k8_4db": ("hdr_rssi_4k8", (7,)),
    "hdr_adjacent_strong": ("hdr_adjacent", (2, 39)),
}


def scenarios(kit):
    table = {
        "hdr_impulse_snr_survey": impulse_snr(kit, range(SURVEY_CHANNELS["impulse"])),
        "hdr_rssi_4k8_survey": low_rssi(kit, range(SURVEY_CHANNELS["rssi"])),
        "hdr_adjacent_survey": strong_neighbour(kit, range(SURVEY_CHANNELS["neighbour"])),
    }
    for rate, name in RATE_NAMES.items():
        for esn0 in SHORT_ESN0_DB:
            table["hdr_snr_%s_%ddb_survey" % (name, esn0)] = short_snr(
                kit, rate, esn0, range(SURVEY_CHANNELS["short_%d" % rate]))
    families = {"hdr_impulse_snr": lambda channels: impulse_snr(kit, channels),
                "hdr_rssi_4k8": lambda channels: low_rssi(kit, channels),
                "hdr_adjacent": lambda channels: strong_neighbour(kit, channels)}
    for rate, name in RATE_NAMES.items():
        for esn0 in SHORT_ESN0_DB:
            families["hdr_snr_%s_%ddb" % (name, esn0)] = \
                lambda channels, rate=rate, esn0=esn0: short_snr(kit, rate, esn0, channels)
    for test, (family, channels) in PICKED.items():
        table[test] = families[family](channels)
    return table
