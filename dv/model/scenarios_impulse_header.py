# ============================================================================
# scenarios_impulse_header.py : long impulses and header accuracy scenarios
# ============================================================================
"""Scenarios of the long-impulse and header-accuracy tests, registered by
gen_stimulus.py with the gen_stimulus module as their kit, as in
scenarios_acq.py.

An impulse is a run of consecutive beats of random phase, its power a fixed
step above the burst power Ps. The impulses outlast the blanking hold of the
AGC, so the first beat after a hold meets the impulse again.
"""

import airframe

# ----------------------------------------------------------------------------
# Conditions
# ----------------------------------------------------------------------------
OFFSET_HZ = 2400.0
OFFSET_PPM = 100.0
NOISY_GAP = 30                   # squelch open between bursts

IMPULSE_BEATS = 6
IMPULSE_RISE_DB = 30.0           # impulse power over Ps
IMPULSE_ESN0_DB = 15.0
IMPULSE_LENGTH = 32
IMPULSE_LEVELS = (-40.0, -35.0)  # the impulse stays below full scale
IMPULSE_SPACING = 24             # least symbols between two impulses
PREAMBLE_LENGTH = 16
PREAMBLE_SYMBOLS = (4.0, 28.0)   # impulse start, preamble symbols

RSSI_ESN0_DB = (4.0, 5.0)
RSSI_LEVELS = (-40.0, -25.0)
RSSI_LENGTH = 4
SNR_ESN0_DB = 20.0
SNR_LEVELS = (-40.0, -20.0)
SNR_LENGTHS = (0, 4)

PAYLOAD_FIRST = airframe.SYNC_END_SYMBOL + 1 + 8


def random_offsets(rng):
    return float(rng.uniform(-OFFSET_HZ, OFFSET_HZ)), float(rng.uniform(-OFFSET_PPM, OFFSET_PPM))


def payload_impulses(rng, length, count):
    """Impulse positions in symbols, inside the payload and apart."""
    first = PAYLOAD_FIRST
    last = PAYLOAD_FIRST + 8 * length - 2
    while True:
        starts = sorted(float(x) for x in rng.uniform(first, last, count))
        if all(b - a >= IMPULSE_SPACING for a, b in zip(starts, starts[1:])):
            return starts


def no_aborts(plans):
    return [("ABT_CNT", ch, 0) for ch in sorted(plans)]


# ----------------------------------------------------------------------------
# Long impulses
# ----------------------------------------------------------------------------
def impulse_payload(kit, count, channels, frames):
    """Frames at 9.6 kbaud with count long impulses in each payload."""
    def build(rng, args):
        plans = {}
        for ch in range(channels):
            level = float(rng.uniform(*IMPULSE_LEVELS))
            plan = kit.Plan(noise=kit.ebn0_noise(level, 0, IMPULSE_ESN0_DB))
            for index in range(frames):
                freq, ppm = random_offsets(rng)
                frame = kit.Frame(kit.random_payload(rng, IMPULSE_LENGTH), gap=NOISY_GAP,
                                  level=level, freq=freq, ppm=ppm)
                for symbol in payload_impulses(rng, IMPULSE_LENGTH, count):
                    frame.impulses.append((symbol, IMPULSE_BEATS, level + IMPULSE_RISE_DB))
                plan.frames.append(frame)
            plans[ch] = plan
        return dict(plans=plans, criterion="deliver", counters=no_aborts(plans))
    return build


def impulse_preamble(kit, channels, frames):
    """One long impulse in the preamble of every frame, at every rate."""
    def build(rng, args):
        plans = {}
        for ch in range(channels):
            rate = ch % 3
            level = float(rng.uniform(*IMPULSE_LEVELS))
            plan = kit.Plan(rate=rate, noise=kit.ebn0_noise(level, rate, IMPULSE_ESN0_DB))
            for index in range(frames):
                freq, ppm = random_offsets(rng)
                frame = kit.Frame(kit.random_payload(rng, PREAMBLE_LENGTH), rate=rate,
                                  gap=NOISY_GAP, level=level, freq=freq, ppm=ppm)
                symbol = float(rng.uniform(*PREAMBLE_SYMBOLS))
                frame.impulses.append((symbol, IMPULSE_BEATS, level + IMPULSE_RISE_DB))
                plan.frames.append(frame)
            plans[ch] = plan
        return dict(plans=plans, criterion="deliver", counters=no_aborts(plans))
    return build


# ----------------------------------------------------------------------------
# Header accuracy
# ----------------------------------------------------------------------------
def rssi_low(kit, channels, frames):
    """Short frames at 4.8 kbaud near the lowest Es/N0 of the RSSI bound.
    Every other channel sits exactly on the 4 dB edge."""
    def build(rng, args):
        plans = {}
        for ch in range(channels):
            level = float(rng.uniform(*RSSI_LEVELS))
            esn0 = RSSI_ESN0_DB[0] if ch % 2 == 0 else float(rng.uniform(*RSSI_ESN0_DB))
            plan = kit.Plan(rate=1, noise=kit.ebn0_noise(level, 1, esn0))
            for index in range(frames):
                freq, ppm = random_offsets(rng)
                plan.frames.append(kit.Frame(kit.random_payload(rng, RSSI_LENGTH), rate=1,
                                             gap=NOISY_GAP, level=level, freq=freq, ppm=ppm))
            plans[ch] = plan
        return dict(plans=plans, criterion="header")
    return build


def snr_short(kit, channels, frames):
    """Frames of 0 to 4 bytes at 2.4 kbaud and 20 dB Es/N0."""
    def build(rng, args):
        plans = {}
        for ch in range(channels):
            level = float(rng.uniform(*SNR_LEVELS))
            plan = kit.Plan(rate=2, noise=kit.ebn0_noise(level, 2, SNR_ESN0_DB))
            for index in range(frames):
                freq, ppm = random_offsets(rng)
                length = int(rng.integers(SNR_LENGTHS[0], SNR_LENGTHS[1] + 1))
                plan.frames.append(kit.Frame(kit.random_payload(rng, length), rate=2,
                                             gap=NOISY_GAP, level=level, freq=freq, ppm=ppm))
            plans[ch] = plan
        return dict(plans=plans, criterion="header")
    return build


def scenarios(kit):
    return {
        "impulse_long": impulse_payload(kit, 4, 16, 1),
        "impulse_long_one": impulse_payload(kit, 1, 64, 2),
        "impulse_long_preamble": impulse_preamble(kit, 24, 3),
        "hdr_rssi_4k8_low": rssi_low(kit, 16, 16),
        "hdr_snr_2k4_short": snr_short(kit, 32, 8),
    }
