# ============================================================================
# scenarios_acq.py : acquisition, squelch, neighbour and slip scenarios
# ============================================================================
"""Scenarios of the acquisition tests, registered by gen_stimulus.py.

Each builder takes the random generator and arguments of gen_stimulus.build
and returns the same scenario dictionary as the builders there. The kit is
the gen_stimulus module itself, handed over at registration, so this file
imports nothing from it.
"""

import numpy as np

import airframe
import channel

CORNERS = ((2400.0, 100.0), (-2400.0, -100.0), (2400.0, -100.0), (-2400.0, 100.0))
LEAD = (16.0, 200.0)             # noise symbols ahead of a burst
ACQ_CHANNELS = 100
ACQ_FRAMES = 4
ACQ_LENGTH = 4
ACQ_EBN0_DB = 10.0
SQUELCH_LEVEL = 40               # CFG.SQ_LEVEL of the squelch scenarios
SQUELCH_MARGIN_DB = 3.0          # noise below the opening level
STEP_DEGREES = (120.0, -120.0, 135.0, -135.0)
STEP_EBN0_DB = 15.0
FREQ_STEPS = (0.03, -0.05)       # carrier frequency steps that slip, symbol rates
FREQ_STEP_EBN0_DB = 10.0
SLIP_NOISE_EBN0_DB = 4.0


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------

def stratified_leads(rng, count):
    """One lead from each of count equal slices of LEAD, in random order.

    Every lead is still uniform over LEAD, and the channels end close
    together, so little time is spent on the longest channel alone.
    The fraction of a symbol gives each burst a random timing.
    """
    low, high = LEAD
    width = (high - low) / count
    leads = low + width * (np.arange(count) + rng.uniform(0.0, 1.0, count))
    return [float(x) for x in rng.permutation(leads)]


def spread_offsets(rng, index, ch):
    """Offsets uniform over the range, the first burst of every fourth
    channel at a corner of it."""
    if index == 0 and ch % 4 == 0:
        return CORNERS[(ch // 4) % 4]
    return float(rng.uniform(-2400.0, 2400.0)), float(rng.uniform(-100.0, 100.0))


def no_offsets(rng, index, ch):
    return 0.0, 0.0


def acq_plan(kit, rng, ch, rate, frames, length, offsets, ebn0=ACQ_EBN0_DB, level=None,
             sq_level=None):
    level = float(rng.uniform(-35.0, -20.0)) if level is None else level
    plan = kit.Plan(rate=rate, noise=kit.ebn0_noise(level, rate, ebn0), sq_level=sq_level)
    for index, lead in enumerate(stratified_leads(rng, frames)):
        freq, ppm = offsets(rng, index, ch)
        plan.frames.append(kit.Frame(kit.random_payload(rng, length), rate=rate, gap=lead,
                                     level=level, freq=freq, ppm=ppm))
    return plan


# ----------------------------------------------------------------------------
# Acquisition rate
# ----------------------------------------------------------------------------

def acq_rate(kit, rate):
    """Bursts at 10 dB Eb/N0 over the full offset range, squelch at reset."""
    def build(rng, args):
        plans = {ch: acq_plan(kit, rng, ch, rate, ACQ_FRAMES, ACQ_LENGTH, spread_offsets)
                 for ch in range(ACQ_CHANNELS)}
        return dict(plans=plans, criterion="acq")
    return build


# ----------------------------------------------------------------------------
# Adjacent channels
# ----------------------------------------------------------------------------

def adjacent_both(kit):
    """Equal-power neighbours 12.5 kHz above and below every channel."""
    def build(rng, args):
        plans = {}
        for ch in range(8):
            level = -25.0
            plan = kit.Plan(noise=kit.ebn0_noise(level, 0, 15.0))
            plan.adjacent = [(channel.BAUD[0], level, 1), (channel.BAUD[0], level, -1)]
            for index in range(3):
                plan.frames.append(kit.Frame(kit.random_payload(rng, 16), gap=30, level=level))
            plans[ch] = plan
        return dict(plans=plans, criterion="exact")
    return build


def adjacent_strong(kit):
    """One neighbour 10 dB above the channel's level, above or below it."""
    def build(rng, args):
        plans = {}
        for ch in range(32):
            plan = acq_plan(kit, rng, ch, 0, 4, ACQ_LENGTH, no_offsets)
            level = plan.frames[0].level
            plan.adjacent = (channel.BAUD[0], level + 10.0, 1 if ch % 2 == 0 else -1)
            plans[ch] = plan
        return dict(plans=plans, criterion="acq")
    return build


# ----------------------------------------------------------------------------
# Squelch
# ----------------------------------------------------------------------------

def squelch(kit, rate):
    """Channels 0 and 1 carry bursts at 10 dB Eb/N0 well above the squelch
    level, channels 2 and 3 noise alone 3 dB below it. The testbench prints
    STATUS of channels 0 to 3, which check_squelch.py scores."""
    def build(rng, args):
        plans = {}
        for ch in range(2):
            plans[ch] = acq_plan(kit, rng, ch, rate, 4, 8, no_offsets, level=-25.0,
                                 sq_level=SQUELCH_LEVEL)
        for ch in range(2, 4):
            plans[ch] = kit.Plan(rate=rate, sq_level=SQUELCH_LEVEL,
                                 noise=channel.dbfs_power(-SQUELCH_LEVEL - SQUELCH_MARGIN_DB))
        counters = [("ABT_CNT", ch, 0) for ch in range(2, 4)]
        return dict(plans=plans, criterion="acq", counters=counters)
    return build


# ----------------------------------------------------------------------------
# Carrier phase steps
# ----------------------------------------------------------------------------

def inverted_crc(payload, symbol):
    """CRC register after a frame whose decisions invert from symbol on."""
    bits = airframe.frame_bits(payload)
    bits[symbol:] ^= 1
    body = np.packbits(bits[airframe.SYNC_END_SYMBOL + 1:]).tobytes()
    return airframe.crc16(body)


def phase_step(kit, degrees, span, abort):
    """Three clean frames per channel, the second with a carrier phase step
    from the middle of its payload.

    A step of 180 degrees leaves the phase error unchanged, so the loop
    cannot see it and the frame ends with a bad CRC, delivered flagged. Two
    turns spread over 48 symbols (400 Hz at 9.6 kbaud) carry the loop phase
    more than a quarter turn ahead of what its integrator predicts within
    33 symbols at any amplitude from 1448 to 2896 LSB, a slip of section
    7.2 of the demodulator description, so that frame is aborted.
    """
    def build(rng, args):
        plans = {}
        length = 16
        middle = airframe.SYNC_END_SYMBOL + 1 + 8 + 4 * length
        for ch in range(4):
            plan = kit.Plan()
            for index in range(3):
                frame = kit.Frame(kit.random_payload(rng, length), gap=60 if index else 20,
                                  level=-25.0, absent=abort and index == 1)
                if index == 1:
                    frame.phase_steps.append((middle, np.radians(degrees), span))
                    if not abort:
                        assert inverted_crc(frame.payload, middle) != 0
                plan.frames.append(frame)
            plans[ch] = plan
        counters = [("ABT_CNT", ch, 1 if abort else 0) for ch in plans]
        counters += [("CRC_CNT", ch, 0 if abort else 1) for ch in plans]
        return dict(plans=plans, criterion="deliver", counters=counters,
                    slips={ch: 1 if abort else 0 for ch in plans})
    return build


def freq_step(kit):
    """A carrier frequency step from the middle of the payload, held to the
    end of the burst, on two channels per rate, with a clean burst before
    and after it on the same channel.

    Steps of 0.03 and 0.05 of the symbol rate slip in every frame of the
    model (section 10.6 of the demodulator description), so the frame is
    aborted and counted in ABT_CNT.SLIP, and the next burst is delivered.
    """
    def build(rng, args):
        plans = {}
        length = 16
        middle = airframe.SYNC_END_SYMBOL + 1 + 8 + 4 * length
        span = 8 * (length + 3) + airframe.SYNC_END_SYMBOL + 1 - middle + 2 * channel.PULSE_SPAN
        for rate in range(3):
            for index, step in enumerate(FREQ_STEPS):
                level = -25.0
                plan = kit.Plan(rate=rate, noise=kit.ebn0_noise(level, rate, FREQ_STEP_EBN0_DB))
                for order in range(3):
                    frame = kit.Frame(kit.random_payload(rng, length), rate=rate,
                                      gap=(20, 20, 160)[order], level=level, absent=order == 1)
                    if order == 1:
                        frame.phase_steps.append((middle, 2 * np.pi * step * span, span))
                    plan.frames.append(frame)
                plans[len(FREQ_STEPS) * rate + index] = plan
        counters = [("ABT_CNT", ch, 1) for ch in plans]
        counters += [("CRC_CNT", ch, 0) for ch in plans]
        return dict(plans=plans, criterion="deliver", counters=counters,
                    slips={ch: 1 for ch in plans})
    return build


def slip_noise(kit):
    """Sixteen channels of 64-byte frames at 4 dB Eb/N0 at 9.6 kbaud.

    check_slip.py runs the floating-point model on the same input and
    compares the slips it finds against the phase sent with the SLIP aborts
    of ABT_CNT.
    """
    def build(rng, args):
        plans = {}
        level = -25.0
        for ch in range(16):
            plan = kit.Plan(rate=0, noise=kit.ebn0_noise(level, 0, SLIP_NOISE_EBN0_DB))
            for order in range(6):
                plan.frames.append(kit.Frame(kit.random_payload(rng, 64), gap=24, level=level))
            plans[ch] = plan
        return dict(plans=plans, criterion="ber", ebn0=SLIP_NOISE_EBN0_DB, slips="model")
    return build


def step_not_slip(kit):
    """Steps of 120 and 135 degrees either way from the middle of the payload,
    one per channel at each rate, at 15 dB Eb/N0, and a clean burst 60
    symbols later.

    The loop follows a step by a quarter turn at most, so it settles half a
    turn from the carrier and the rest of the frame is inverted. The frame is
    delivered with CRC_ERR and nothing is counted as a slip, which
    check_slip.py reads from ABT_CNT.
    """
    def build(rng, args):
        plans = {}
        length = 16
        middle = airframe.SYNC_END_SYMBOL + 1 + 8 + 4 * length
        for rate in range(3):
            for index, degrees in enumerate(STEP_DEGREES):
                level = -25.0
                plan = kit.Plan(rate=rate, noise=kit.ebn0_noise(level, rate, STEP_EBN0_DB))
                stepped = kit.Frame(kit.random_payload(rng, length), rate=rate, gap=20,
                                    level=level)
                stepped.phase_steps.append((middle, np.radians(degrees), 0))
                assert inverted_crc(stepped.payload, middle) != 0
                plan.frames.append(stepped)
                plan.frames.append(kit.Frame(kit.random_payload(rng, length), rate=rate,
                                             gap=60, level=level))
                plans[len(STEP_DEGREES) * rate + index] = plan
        counters = [("ABT_CNT", ch, 0) for ch in plans]
        counters += [("CRC_CNT", ch, 1) for ch in plans]
        return dict(plans=plans, criterion="deliver", counters=counters,
                    slips={ch: 0 for ch in plans})
    return build


# ----------------------------------------------------------------------------
# Registration
# ----------------------------------------------------------------------------

def scenarios(kit):
    table = {
        "adjacent": adjacent_both(kit),
        "adjacent_strong": adjacent_strong(kit),
        "slip_180": phase_step(kit, 180.0, 0, False),
        "slip_ramp": phase_step(kit, 720.0, 48, True),
        "slip_step": step_not_slip(kit),
        "slip_freq_step": freq_step(kit),
        "slip_noise_4": slip_noise(kit),
    }
    for rate in range(3):
        table["acq_rate_%d" % rate] = acq_rate(kit, rate)
        table["squelch_%d" % rate] = squelch(kit, rate)
    return table
