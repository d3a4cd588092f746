# ============================================================================
# scenarios_reacq.py : bursts that start right after a REACQ
# ============================================================================
"""Scenarios of the reacquire tests, registered by gen_stimulus.py.

Every channel carries pairs of bursts. The first burst of a pair has a
length byte above 64, so the synchronizer aborts it at the length byte and
raises REACQ. Its transmission stops a few symbols later, and the second
burst, at the opposite carrier offset, starts right after the REACQ. Its
preamble thus enters the estimator while the line still holds the first
burst.
"""

import airframe
import channel

REACQ_CHANNELS = 32
REACQ_PAIRS = 4
REACQ_LENGTH = 8
ABORT_LENGTH = 255
PAIR_GAP = 30                    # noise symbols ahead of each pair

# Symbols of the aborted burst that are sent: up to the length byte and the
# receiver's delay of 4.5 symbols, plus one
ABORT_SYMBOLS = airframe.SYNC_END_SYMBOL + 8 + 7

# Second burst's first symbol centre after the last symbol of the first
FOLLOW_SYMBOLS = (1.0, 3.0)


def reacq_after_abort(kit, rate, ebn0):
    """Pairs of an aborted burst and a burst right behind its REACQ."""
    def build(rng, args):
        plans = {}
        for ch in range(REACQ_CHANNELS):
            level = float(rng.uniform(-35.0, -20.0))
            plan = kit.Plan(rate=rate, noise=kit.ebn0_noise(level, rate, ebn0))
            for index in range(REACQ_PAIRS):
                freq = float(rng.uniform(-2400.0, 2400.0))
                ppm = float(rng.uniform(-100.0, 100.0))
                aborted = kit.Frame(b"", rate=rate, gap=PAIR_GAP, level=level, freq=-freq,
                                    ppm=ppm, length=ABORT_LENGTH)
                aborted.cut = ABORT_SYMBOLS
                follow = float(rng.uniform(*FOLLOW_SYMBOLS))
                plan.frames.append(aborted)
                plan.frames.append(kit.Frame(kit.random_payload(rng, REACQ_LENGTH), rate=rate,
                                             gap=follow - 2 * channel.PULSE_SPAN, level=level,
                                             freq=freq, ppm=ppm))
            plans[ch] = plan
        return dict(plans=plans, criterion="deliver")
    return build


def scenarios(kit):
    table = {}
    for rate, name in ((0, "9k6"), (2, "2k4")):
        for ebn0 in (10, 20):
            table["reacq_abort_%s_%d" % (name, ebn0)] = reacq_after_abort(kit, rate, float(ebn0))
    return table
