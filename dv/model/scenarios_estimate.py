# ============================================================================
# scenarios_estimate.py : stale and tail carrier estimate scenarios
# ============================================================================
"""Scenarios of the carrier estimate tests, registered by gen_stimulus.py.

The stale tests send pairs on every channel. The first burst of a pair
starts no frame, because its sync word is wrong, its length byte is above
64 or it lies under the squelch. The second burst is a good frame at its own
carrier and clock offset, close behind the first, and must be delivered with
its header within the datasheet's bounds.

The tail tests send one strong burst per channel shortly after the enable,
over a noise floor that keeps the squelch closed or just open, and check
the header SNR of every frame.

A first burst with a wrong sync word is not a frame, so its bits ride on the
payload of its Frame as RawBits, and frame_symbols() sends them as they are.
"""

import numpy as np

import airframe
import channel

PAIR_CHANNELS = 16
PAIR_LEVEL = -30.0                # burst power that sets the noise
PAIR_ESN0_DB = 20.0
PAIR_LENGTH = 4
FIRST_SYMBOL = 40                 # first symbol of the first burst
FOLLOW = (10.0, 50.0)             # second burst after the last symbol of the first
BAD_SYNC_WORD = 0x22DB
BAD_SYNC_BYTES = 6
ABORT_LENGTH = 0xA0
ABORT_PAYLOAD = 32
ABORT_PAIRS = 64
SYNC_ERR_RESET = 1

SQUELCH_LEVEL = 35
SQUELCH_FIRST_DBFS = -45.0
SQUELCH_SECOND_DBFS = -25.0
SQUELCH_FOLLOW = (20.0, 60.0)

CLEAN_ERRORS = 2
CLEAN_FOLLOW = 40.0
CLEAN_LEVELS = (-35.0, -20.0)

TAIL_CHANNELS = 64
TAIL_NOISE_DBFS = -74.0
TAIL_LEVEL = -25.0
TAIL_FIRST = (60.0, 70.0)         # first symbol after the enable
TAIL_EXAMPLE = (200.6, 27.0)      # carrier Hz and clock ppm of channel 0 at 4.8 kbaud
ENABLE_CHANNELS = 128
ENABLE_ESN0_DB = 25.0
ENABLE_HIGH_ESN0_DB = 35.0
ENABLE_LEAD = (0.0, 8.0)          # pulse start after the enable


# ----------------------------------------------------------------------------
# Bursts that are not frames
# ----------------------------------------------------------------------------

class RawBits(bytes):
    """Bytes reported for a burst, with the bits that are sent for it."""

    def __new__(cls, data, bits):
        item = super().__new__(cls, bytes(data))
        item.bits = np.asarray(bits, dtype=np.uint8)
        return item


FRAME_SYMBOLS = airframe.frame_symbols


def frame_symbols(payload, crc_error=False, length=None, inverted=False):
    if isinstance(payload, RawBits):
        return airframe.bits_to_symbols(payload.bits, inverted)
    return FRAME_SYMBOLS(payload, crc_error, length, inverted)


def send_raw_bits():
    # The kit lays out every burst through airframe.frame_symbols, so the
    # wrapper is put in its place before the layout of these scenarios.
    airframe.frame_symbols = frame_symbols


def sync_distance(bits):
    """Fewest bit errors of any 16-bit window against the sync word, either
    polarity."""
    bits = np.asarray(bits, dtype=int)
    word = airframe.byte_bits(airframe.SYNC_WORD.to_bytes(2, "big")).astype(int)
    windows = np.lib.stride_tricks.sliding_window_view(bits, airframe.SYNC_BITS)
    errors = (windows != word).sum(axis=1)
    return int(np.minimum(errors, airframe.SYNC_BITS - errors).min())


def preamble_bits():
    return np.array([1, 0] * (airframe.PREAMBLE_SYMBOLS // 2), dtype=np.uint8)


def bad_sync_burst(rng):
    """Preamble, 0x22DB and six random bytes, with no sync word found
    anywhere within SYNC_ERR."""
    while True:
        data = rng.integers(0, 256, BAD_SYNC_BYTES, dtype=np.uint8).tobytes()
        bits = np.concatenate([preamble_bits(),
                               airframe.byte_bits(BAD_SYNC_WORD.to_bytes(2, "big")),
                               airframe.byte_bits(data)])
        if sync_distance(bits) > SYNC_ERR_RESET:
            return RawBits(data, bits)


def two_error_burst(rng, length):
    """A whole frame with two sync-word bits flipped."""
    while True:
        payload = rng.integers(0, 256, length, dtype=np.uint8).tobytes()
        bits = airframe.frame_bits(payload).copy()
        for index in rng.choice(airframe.SYNC_BITS, CLEAN_ERRORS, replace=False):
            bits[airframe.PREAMBLE_SYMBOLS + index] ^= 1
        if sync_distance(bits) > SYNC_ERR_RESET:
            return RawBits(payload, bits)


def abort_payload(rng):
    """The aborted frame's payload, with no sync word in it within SYNC_ERR."""
    while True:
        payload = rng.integers(0, 256, ABORT_PAYLOAD, dtype=np.uint8).tobytes()
        bits = airframe.frame_bits(payload, length=ABORT_LENGTH)
        if sync_distance(bits[airframe.SYNC_END_SYMBOL + 1:]) > SYNC_ERR_RESET:
            return payload


def quiet_counters(plans, aborts=0):
    """No CRC failure on any channel, and no abort but the expected ones."""
    return ([("ABT_CNT", ch, aborts) for ch in plans]
            + [("CRC_CNT", ch, 0) for ch in plans])


def random_offsets(rng):
    return float(rng.uniform(-2400.0, 2400.0)), float(rng.uniform(-100.0, 100.0))


# ----------------------------------------------------------------------------
# Pairs
# ----------------------------------------------------------------------------

def first_frame(kit, rng, kind, rate, level):
    freq, ppm = random_offsets(rng)
    gap = FIRST_SYMBOL - channel.PULSE_SPAN
    if kind == "length":
        return kit.Frame(abort_payload(rng), rate=rate, gap=gap, level=level, freq=freq,
                         ppm=ppm, length=ABORT_LENGTH)
    if kind == "squelch":
        return kit.Frame(kit.random_payload(rng, PAIR_LENGTH), rate=rate, gap=gap, level=level,
                         freq=freq, ppm=ppm, absent=True)
    raw = bad_sync_burst(rng) if kind == "sync" else two_error_burst(rng, PAIR_LENGTH)
    frame = kit.Frame(b"", rate=rate, gap=gap, level=level, freq=freq, ppm=ppm, absent=True)
    frame.payload = raw
    frame.length = len(raw)
    return frame


def stale_pairs(kit, kind, rate=0, pairs=None):
    """One pair per channel: a burst that starts no frame, then a good frame."""
    def build(rng, args):
        send_raw_bits()
        plans = {}
        for ch in range(pairs or PAIR_CHANNELS):
            if kind == "clean":
                first_level = second_level = float(rng.uniform(*CLEAN_LEVELS))
                plan = kit.Plan(rate=rate)
                follow = CLEAN_FOLLOW
            elif kind == "squelch":
                first_level, second_level = SQUELCH_FIRST_DBFS, SQUELCH_SECOND_DBFS
                plan = kit.Plan(rate=rate, noise=kit.ebn0_noise(PAIR_LEVEL, rate, PAIR_ESN0_DB),
                                sq_level=SQUELCH_LEVEL)
                follow = float(rng.uniform(*SQUELCH_FOLLOW))
            else:
                first_level = second_level = PAIR_LEVEL
                plan = kit.Plan(rate=rate, noise=kit.ebn0_noise(PAIR_LEVEL, rate, PAIR_ESN0_DB))
                follow = float(rng.uniform(*FOLLOW))
            plan.frames.append(first_frame(kit, rng, kind, rate, first_level))

            freq, ppm = random_offsets(rng)
            plan.frames.append(kit.Frame(kit.random_payload(rng, PAIR_LENGTH), rate=rate,
                                         gap=follow - 2 * channel.PULSE_SPAN,
                                         level=second_level, freq=freq, ppm=ppm))
            plans[ch] = plan
        aborts = 1 if kind == "length" else 0
        return dict(plans=plans, criterion="exact", counters=quiet_counters(plans, aborts))
    return build


# ----------------------------------------------------------------------------
# Strong bursts after the enable
# ----------------------------------------------------------------------------

def tail_strong(kit, rate):
    """A -25 dBFS burst over white noise at -74 dBFS, 60 to 70 symbols after
    the enable."""
    def build(rng, args):
        plans = {}
        for ch in range(TAIL_CHANNELS):
            plan = kit.Plan(rate=rate, noise=channel.dbfs_power(TAIL_NOISE_DBFS))
            freq, ppm = random_offsets(rng)
            if ch == 0 and rate == 1:
                freq, ppm = TAIL_EXAMPLE
            first = float(rng.uniform(*TAIL_FIRST))
            plan.frames.append(kit.Frame(kit.random_payload(rng, PAIR_LENGTH), rate=rate,
                                         gap=first - channel.PULSE_SPAN, level=TAIL_LEVEL,
                                         freq=freq, ppm=ppm))
            plans[ch] = plan
        return dict(plans=plans, criterion="exact", counters=quiet_counters(plans))
    return build


def tail_enable(kit, rate, esn0=ENABLE_ESN0_DB, channels=ENABLE_CHANNELS):
    """A burst at esn0 dB Es/N0 whose pulse starts 0 to 8 symbols after the
    enable."""
    def build(rng, args):
        plans = {}
        for ch in range(channels):
            plan = kit.Plan(rate=rate, noise=kit.ebn0_noise(PAIR_LEVEL, rate, esn0))
            freq, ppm = random_offsets(rng)
            plan.frames.append(kit.Frame(kit.random_payload(rng, PAIR_LENGTH), rate=rate,
                                         gap=float(rng.uniform(*ENABLE_LEAD)), level=PAIR_LEVEL,
                                         freq=freq, ppm=ppm))
            plans[ch] = plan
        return dict(plans=plans, criterion="exact", counters=quiet_counters(plans))
    return build


def scenarios(kit):
    table = {
        "est_stale_sync_err": stale_pairs(kit, "sync"),
        "est_stale_len_abort": stale_pairs(kit, "length", pairs=ABORT_PAIRS),
        "est_stale_squelch": stale_pairs(kit, "squelch"),
        "est_tail_enable_0": tail_enable(kit, 0),
        "est_tail_enable_35": tail_enable(kit, 0, esn0=ENABLE_HIGH_ESN0_DB, channels=TAIL_CHANNELS),
    }
    for rate in range(3):
        table["est_stale_clean_%d" % rate] = stale_pairs(kit, "clean", rate)
    for rate in (1, 2):
        table["est_tail_strong_%d" % rate] = tail_strong(kit, rate)
    return table
