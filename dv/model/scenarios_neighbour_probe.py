# ============================================================================
# scenarios_neighbour_probe.py : header bounds beside adjacent neighbours
# ============================================================================
"""Scenarios of the neighbour header tests, registered by gen_stimulus.py
with the gen_stimulus module as their kit, as in scenarios_acq.py.

A survey covers one pair of burst rate and neighbour rate. Its channels run
every case of carrier offsets, Es/N0 and payload length, with a random-data
neighbour 10 dB above the burst in the adjacent channel, above the channel
and below it on alternate blocks of channels. The neighbour's carrier lies
11 kHz or more from the burst's carrier in every case. Each channel draws
from its own generators and every channel of a survey has the same length,
so a listed test that reruns picked channels of a survey with the survey's
seed sees the same input.
"""

import channel
import scenarios_header_bounds as bounds

# ----------------------------------------------------------------------------
# Conditions
# ----------------------------------------------------------------------------
RISE_DB = 10.0                   # neighbour power over Ps
LEVELS = (-35.0, -20.0)
LEADS = (16.0, 200.0)            # noise symbols ahead of each frame
LEAST_SPACING_HZ = 11000.0       # neighbour carrier from the burst carrier
TOWARDS_HZ = 750.0               # each carrier towards the other
OFFSET_HZ = 2400.0
OFFSET_PPM = 100.0
SURVEY_SYMBOLS = 2000            # channel length in symbols of the burst

MODES = ("centred", "towards", "random")
ESN0_DB = (10.0, 5.0)
LENGTHS = (4, 32)
CASES = tuple((mode, esn0, length) for mode in MODES for esn0 in ESN0_DB for length in LENGTHS)
SIDE_BLOCK = len(CASES)          # channels of one side before the other
SURVEY_CHANNELS = 8 * len(CASES)

# Burst rate and neighbour rate of each survey, the pair of 9.6 kbaud alone
# excepted
PAIRS = ((1, 0), (1, 1), (2, 0), (2, 2), (0, 1), (0, 2))


# ----------------------------------------------------------------------------
# Channel cases
# ----------------------------------------------------------------------------
def case_of(ch):
    """(mode, Es/N0, length, side) of a survey channel."""
    mode, esn0, length = CASES[ch % len(CASES)]
    side = 1 if (ch // SIDE_BLOCK) % 2 == 0 else -1
    return mode, esn0, length, side


def burst_offsets(draw, mode, side, neighbour_hz):
    """Carrier and clock offsets of one burst, its carrier 11 kHz or more
    from the neighbour's."""
    if mode == "centred":
        return 0.0, 0.0
    if mode == "towards":
        return side * TOWARDS_HZ, 0.0
    reach = neighbour_hz + side * (channel.CHANNEL_SPACING - LEAST_SPACING_HZ)
    low, high = (-OFFSET_HZ, min(OFFSET_HZ, reach)) if side > 0 else \
        (max(-OFFSET_HZ, reach), OFFSET_HZ)
    return float(draw.uniform(low, high)), float(draw.uniform(-OFFSET_PPM, OFFSET_PPM))


def survey(kit, rate, neighbour_rate, channels):
    """Frames of one case per channel at one rate beside one neighbour."""
    def build(rng, args):
        plans = {}
        length = 0
        for ch in channels:
            mode, esn0, size, side = case_of(ch)
            draw = bounds.channel_draws(args, ch)
            level = float(draw.uniform(*LEVELS))
            neighbour_hz = -side * TOWARDS_HZ if mode == "towards" else 0.0
            plan = kit.Plan(rate=rate, noise=kit.ebn0_noise(level, rate, esn0))
            plan.adjacent = (channel.BAUD[neighbour_rate], level + RISE_DB, side, neighbour_hz)
            plan.case = (mode, esn0, size, side)

            def make(index):
                freq, ppm = burst_offsets(draw, mode, side, neighbour_hz)
                gap = bounds.first_gap(index, float(draw.uniform(*LEADS)))
                return kit.Frame(kit.random_payload(draw, size), rate=rate, gap=gap,
                                 level=level, freq=freq, ppm=ppm)

            length = bounds.fill(plan, SURVEY_SYMBOLS, make)
            plans[ch] = plan
        return dict(plans=plans, criterion="header", beats_per_channel=length)
    return build


# ----------------------------------------------------------------------------
# Registration
# ----------------------------------------------------------------------------
def survey_name(rate, neighbour_rate):
    return "nb_%s_by_%s" % (bounds.RATE_NAMES[rate], bounds.RATE_NAMES[neighbour_rate])


# Channels picked from one survey seed, which the listed test must run with
PICKED = {
    "hdr_nb_4k8_by_9k6_centred": ("nb_4k8_by_9k6", (27, 37, 50, 72)),
    "hdr_nb_4k8_by_9k6_towards": ("nb_4k8_by_9k6", (17, 40, 42)),
    "hdr_nb_4k8_by_9k6_random": ("nb_4k8_by_9k6", (32,)),
    "hdr_nb_4k8_by_4k8_towards": ("nb_4k8_by_4k8", (54,)),
    "hdr_nb_2k4_by_9k6_towards": ("nb_2k4_by_9k6", (54,)),
    "hdr_nb_9k6_by_4k8": ("nb_9k6_by_4k8", (5, 9, 17, 21)),
}


def scenarios(kit):
    table = {}
    families = {}
    for rate, neighbour_rate in PAIRS:
        family = survey_name(rate, neighbour_rate)
        families[family] = lambda channels, rate=rate, other=neighbour_rate: survey(
            kit, rate, other, channels)
        table[family + "_survey"] = families[family](range(SURVEY_CHANNELS))
    for test, (family, channels) in PICKED.items():
        table[test] = families[family](channels)
    return table
