# ============================================================================
# scenarios_header_neighbour.py : header fields beside a strong neighbour
# ============================================================================
"""Scenarios of the header-bound tests beside a 9.6 kbaud data neighbour
10 dB above the burst, 12.5 kHz away behind the channelizer's filter,
registered by gen_stimulus.py with the gen_stimulus module as their kit, as
in scenarios_acq.py.

Each family has a survey scenario over many channels, run outside the suite,
and listed scenarios that rerun the picked channels of one survey seed alone,
as in scenarios_header_bounds.py. The neighbour lies above even channels and
below odd ones.
"""

import numpy as np

import channel
import scenarios_header_bounds as bounds

# ----------------------------------------------------------------------------
# Conditions
# ----------------------------------------------------------------------------
RATE = 0
EBN0_DB = 10.0
LEVELS = (-35.0, -20.0)
LEADS = (16.0, 200.0)            # noise symbols ahead of each frame
RISE_DB = 10.0                   # neighbour power over Ps
OFFSET_PPM = 100.0

SHORT_FRAMES = 8
SHORT_LENGTH = 4
SHORT_SYMBOLS = 2700

OFFSET_FRAMES = 5
OFFSET_LENGTH = 32
OFFSET_SYMBOLS = 2800
TOWARDS_HZ = (350.0, 700.0)      # burst offset towards the neighbour


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
def channel_draws(args, ch):
    return np.random.default_rng([args.seed, ch, 4])


def side_of(ch):
    return 1 if ch % 2 == 0 else -1


# ----------------------------------------------------------------------------
# Neighbour without offsets
# ----------------------------------------------------------------------------
def short_frames(kit, channels):
    """Eight 4-byte frames without carrier or clock offset, each after 16 to
    200 symbols of noise."""
    def build(rng, args):
        plans = {}
        length = 0
        for ch in channels:
            draw = channel_draws(args, ch)
            level = float(draw.uniform(*LEVELS))
            plan = kit.Plan(rate=RATE, noise=kit.ebn0_noise(level, RATE, EBN0_DB))
            plan.adjacent = (channel.BAUD[RATE], level + RISE_DB, side_of(ch))

            def make(index):
                return kit.Frame(kit.random_payload(draw, SHORT_LENGTH), rate=RATE,
                                 gap=float(draw.uniform(*LEADS)), level=level)

            length = bounds.fill(plan, SHORT_SYMBOLS, make, SHORT_FRAMES)
            plans[ch] = plan
        return dict(plans=plans, criterion="header", beats_per_channel=length)
    return build


# ----------------------------------------------------------------------------
# Burst and neighbour offset towards each other
# ----------------------------------------------------------------------------
def opposite_offsets(kit, channels):
    """Five 32-byte frames whose carrier lies u towards the neighbour, u of
    350 to 700 Hz per channel, with the neighbour's carrier u towards the
    burst from its own channel centre, so 12.5 kHz - 2u from the burst's.
    Clock offsets are random per frame within 100 ppm."""
    def build(rng, args):
        plans = {}
        length = 0
        for ch in channels:
            draw = channel_draws(args, ch)
            level = float(draw.uniform(*LEVELS))
            towards = float(draw.uniform(*TOWARDS_HZ))
            side = side_of(ch)
            plan = kit.Plan(rate=RATE, noise=kit.ebn0_noise(level, RATE, EBN0_DB))
            plan.adjacent = (channel.BAUD[RATE], level + RISE_DB, side, -side * towards)

            def make(index):
                payload = kit.random_payload(draw, OFFSET_LENGTH)
                gap = float(draw.uniform(*LEADS))
                ppm = float(draw.uniform(-OFFSET_PPM, OFFSET_PPM))
                return kit.Frame(payload, rate=RATE, gap=gap, level=level,
                                 freq=side * towards, ppm=ppm)

            length = bounds.fill(plan, OFFSET_SYMBOLS, make, OFFSET_FRAMES)
            plans[ch] = plan
        return dict(plans=plans, criterion="header", beats_per_channel=length)
    return build


# ----------------------------------------------------------------------------
# Registration
# ----------------------------------------------------------------------------
SURVEY_CHANNELS = {"4byte": 128, "offsets": 128}

# Channels picked from one survey seed, which the listed test must run with
PICKED = {
    "hdr_neighbour_4byte": ("hdr_neighbour_4byte", (68, 115)),
    "hdr_neighbour_offsets": ("hdr_neighbour_offsets", (28, 43)),
    "hdr_neighbour_offsets_2": ("hdr_neighbour_offsets", (24,)),
}


def scenarios(kit):
    families = {"hdr_neighbour_4byte": lambda channels: short_frames(kit, channels),
                "hdr_neighbour_offsets": lambda channels: opposite_offsets(kit, channels)}
    table = {}
    for name, count in SURVEY_CHANNELS.items():
        family = "hdr_neighbour_" + name
        table[family + "_survey"] = families[family](range(count))
    for test, (family, channels) in PICKED.items():
        table[test] = families[family](channels)
    return table
