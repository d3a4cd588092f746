# ============================================================================
# scenarios_ds.py : named scenarios of the Mintaka-DS top-level tests
# ============================================================================

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, ".."))
import ds_channel   # noqa: E402

NOISE_DBFS = -30.0
QUIET_DBFS = -60.0
CLEAN_DBFS = -20.0
RANGE_HZ = 2400.0
RANGE_PPM = 100.0
CFG_RESET = 0x00812F00
REG_CFG = 0x00
REG_CMD = 0x04
REG_TABLE = 0x0800
ABT_CLEAR = 0x01000000


def test_codes():
    return ds_channel.codes()


def level_for(ebn0_db, noise_dbfs=NOISE_DBFS):
    return float(ds_channel.signal_dbfs(ebn0_db, noise_dbfs))


# ----------------------------------------------------------------------------
# Plans
# ----------------------------------------------------------------------------
class Burst:
    def __init__(self, payload, code=0, gap=2.0, level=CLEAN_DBFS, freq=0.0, ppm=0.0,
                 phase=None, offset=0.0, crc_error=False, length=None, inverted=False,
                 absent=False, reason="", symbols=None, kind="plain", word=None):
        self.payload = bytes(payload)
        self.code = code
        self.gap = gap                  # symbols of input before the burst
        self.level = level
        self.freq = freq
        self.ppm = ppm
        self.phase = phase              # carrier phase, random when None
        self.offset = offset            # beats added to the start
        self.crc_error = crc_error
        self.length = len(self.payload) if length is None else length
        self.inverted = inverted
        self.absent = absent
        self.reason = reason
        self.symbols = symbols          # symbols sent, all when None
        self.kind = kind
        self.word = word                # chips other than the table entry's
        self.impulses = []              # (symbol, beats, level dBFS)
        self.writes = []                # (symbol, channel register, data)
        self.global_writes = []         # (symbol, address, data)
        self.clip = None


class Narrowband:
    """A 9.6 kbaud Mintaka-RX burst on the channel."""

    def __init__(self, payload, gap=2.0, level=-15.0, freq=0.0):
        self.payload = bytes(payload)
        self.gap = gap
        self.level = level
        self.freq = freq


class Plan:
    def __init__(self, code=0, noise_dbfs=NOISE_DBFS, crc_drop=False, thresh=None,
                 sync_err=None, dot_run=None):
        self.code = code
        self.noise_dbfs = noise_dbfs
        self.crc_drop = crc_drop
        self.thresh = thresh
        self.sync_err = sync_err
        self.dot_run = dot_run
        self.words = test_codes()
        self.bursts = []
        self.narrowband = []
        self.neighbours = []            # (baud, level dBFS, side) in the adjacent channels
        self.fill = None                # "saturated" for full-scale random beats
        self.lead = 0.0                 # symbols before the first burst
        self.tail = 3.0                 # symbols after the last burst
        self.length = 0                 # beats at least

    def cfg(self):
        word = CFG_RESET | ((self.code & 0xF) << 4) | 0x1 | (0x8 if self.crc_drop else 0)
        if self.thresh is not None:
            word = (word & ~0x0000FF00) | (self.thresh << 8)
        if self.sync_err is not None:
            word = (word & ~0x000F0000) | (self.sync_err << 16)
        if self.dot_run is not None:
            word = (word & ~0x00F00000) | (self.dot_run << 20)
        return word


class Scenario:
    def __init__(self, plans, criterion="exact"):
        self.plans = plans
        self.criterion = criterion
        self.counters = []              # (name, channel, value), exact
        self.ranges = []                # (name, channel, low, high)
        self.noise_channels = []
        self.free_channels = []         # channels whose frames are not scored
        self.ebn0 = None
        self.min_bits = 0
        self.compare_channel = None
        self.reset_at = None            # (channel, burst, symbol)
        self.reset_sample = None
        self.sink_stall = 0
        self.fast_runs = []             # (sample index, extra beats, channel)
        self.burst_beats = 0            # beats sent back to back, then a pause
        self.table = None
        self.early_writes = []
        self.length = 0


def payload(rng, length):
    return rng.integers(0, 256, length, dtype=np.uint8).tobytes()


def random_offsets(rng):
    return float(rng.uniform(-RANGE_HZ, RANGE_HZ)), float(rng.uniform(-RANGE_PPM, RANGE_PPM))


def corner(index, rng):
    """The four offset corners with the start a quarter chip off the line grid."""
    freq = RANGE_HZ * (1 if index % 2 == 0 else -1)
    ppm = RANGE_PPM * (1 if (index // 2) % 2 == 0 else -1)
    return freq, ppm, 1.0 + float(rng.integers(0, 2)) * 2.0


def zero_counts(scenario, channels, names=("CRC_CNT", "OVR_CNT", "ABT_CNT")):
    for ch in channels:
        for name in names:
            scenario.counters.append((name, ch, 0))


# ----------------------------------------------------------------------------
# Clean input
# ----------------------------------------------------------------------------
def sc_one_clean(rng, args):
    plan = Plan(code=3, noise_dbfs=QUIET_DBFS)
    plan.lead = 1.5
    plan.bursts.append(Burst(payload(rng, 4), code=3, phase=0.0))
    plan.bursts.append(Burst(b"", code=3, gap=4.0, phase=0.0, inverted=True))
    scenario = Scenario({0: plan})
    zero_counts(scenario, [0])
    return scenario


def sc_multi(channels, lengths=(0, 4)):
    def build(rng, args):
        plans = {}
        for ch in range(channels):
            code = int(rng.integers(0, 16)) if ch % 3 else 5
            plan = Plan(code=code, noise_dbfs=QUIET_DBFS)
            plan.lead = float(rng.uniform(0.0, 3.0))
            freq, ppm = random_offsets(rng)
            length = int(rng.integers(lengths[0], lengths[1] + 1))
            plan.bursts.append(Burst(payload(rng, length), code=code, level=float(
                rng.uniform(-35.0, -15.0)), freq=freq, ppm=ppm, offset=float(rng.uniform(0, 4))))
            plans[ch] = plan
        scenario = Scenario(plans)
        zero_counts(scenario, plans)
        return scenario
    return build


def sc_sync_same_slot(channels):
    # Equal starts and no clock offset put every last sync symbol in one slot
    def build(rng, args):
        plans = {}
        start = float(rng.uniform(1.0, 2.0))
        for ch in range(channels):
            code = ch % 16
            plan = Plan(code=code, noise_dbfs=QUIET_DBFS)
            plan.lead = start
            plan.bursts.append(Burst(b"", code=code, level=float(rng.uniform(-35.0, -15.0)),
                                     freq=float(rng.uniform(-RANGE_HZ, RANGE_HZ))))
            plans[ch] = plan
        scenario = Scenario(plans)
        zero_counts(scenario, plans)
        return scenario
    return build


# ----------------------------------------------------------------------------
# Acquisition
# ----------------------------------------------------------------------------
def acquisition_plans(rng, bursts, channels, leads, corners=0.3, length=0, ebn0=10.0):
    plans = {ch: Plan(code=(3 * ch + 1) % 16) for ch in range(channels)}
    level = level_for(ebn0)
    for index in range(bursts):
        ch = index % channels
        plan = plans[ch]
        if index < bursts * corners:
            freq, ppm, offset = corner(index, rng)
            kind = "corner"
        else:
            freq, ppm = random_offsets(rng)
            offset = float(rng.uniform(0.0, 4.0))
            kind = "plain"
        gap = float(rng.uniform(*leads))
        plan.bursts.append(Burst(payload(rng, length), code=plan.code, gap=gap, level=level,
                                 freq=freq, ppm=ppm, offset=offset, kind=kind))
    return plans


def sc_acq(bursts, channels, leads=(0.0, 8.0), corners=0.3):
    def build(rng, args):
        scenario = Scenario(acquisition_plans(rng, bursts, channels, leads, corners), "acq")
        return scenario
    return build


def sc_acq_corners(rng, args):
    plans = {}
    for ch in range(4):
        plan = Plan(code=(5 * ch + 2) % 16)
        freq, ppm, offset = corner(ch, rng)
        plan.lead = 1.0 + 0.25 * ch
        plan.bursts.append(Burst(b"", code=plan.code, level=level_for(10.0), freq=freq, ppm=ppm,
                                 offset=offset, kind="corner"))
        plans[ch] = plan
    return Scenario(plans, "acq")


def sc_burst_after_noise(leads, channels, per_channel=1):
    # Noise of 0 to 200 symbols before a burst: a frozen candidate list
    # would detect in the noise and blind the channel when the burst comes.
    def build(rng, args):
        plans = {}
        for ch in range(channels):
            plan = Plan(code=(7 * ch + 4) % 16)
            for index in range(per_channel):
                freq, ppm = random_offsets(rng)
                lead = leads[(ch * per_channel + index) % len(leads)] \
                    if isinstance(leads, list) else float(rng.uniform(*leads))
                plan.bursts.append(Burst(b"", code=plan.code, gap=lead, level=level_for(10.0),
                                         freq=freq, ppm=ppm, offset=float(rng.uniform(0, 4))))
            plans[ch] = plan
        return Scenario(plans, "acq")
    return build


def sc_acq_high_snr(rng, args):
    plans = {}
    for ch, esn0 in enumerate((20.0, 30.0, 40.0)):
        plan = Plan(code=(2 * ch + 9) % 16)
        freq, ppm = random_offsets(rng)
        plan.lead = 1.0
        plan.bursts.append(Burst(payload(rng, 2), code=plan.code, level=level_for(esn0),
                                 freq=freq, ppm=ppm, offset=float(rng.uniform(0, 4))))
        plans[ch] = plan
    scenario = Scenario(plans, "deliver")
    zero_counts(scenario, plans, ("OVR_CNT", "ABT_CNT"))
    return scenario


def sc_burst_after_abandon(rng, args):
    # Eight strong preamble symbols draw a detection that the pull-in then
    # abandons. The real burst follows 1 or 6 symbols later.
    plans = {}
    for ch, gap in enumerate((1.0, 6.0)):
        plan = Plan(code=(ch + 11) % 16)
        freq, ppm = random_offsets(rng)
        plan.lead = 1.0
        plan.bursts.append(Burst(b"", code=plan.code, level=level_for(20.0), freq=-freq,
                                 symbols=8, absent=True, reason="cut", kind="lure"))
        plan.bursts.append(Burst(b"", code=plan.code, gap=gap, level=level_for(10.0), freq=freq,
                                 ppm=ppm, kind="after_false"))
        plans[ch] = plan
    return Scenario(plans, "deliver")


def sc_burst_during_false_detection(rng, args):
    # The burst starts while the lure's detection is still in PULL_IN
    plan = Plan(code=14)
    plan.lead = 1.0
    freq, ppm = random_offsets(rng)
    plan.bursts.append(Burst(b"", code=14, level=level_for(20.0), freq=-freq, symbols=6,
                             absent=True, reason="cut", kind="lure"))
    plan.bursts.append(Burst(b"", code=14, gap=0.0, level=level_for(10.0), freq=freq, ppm=ppm,
                             kind="during_false"))
    return Scenario({0: plan}, "deliver")


def sc_lost_lock_track(rng, args):
    # A burst that stops in its preamble leaves TRACK on lost lock, which
    # NOSYNC_CNT counts, and the next burst is delivered
    plan = Plan(code=15)
    plan.lead = 1.0
    freq, ppm = random_offsets(rng)
    plan.bursts.append(Burst(b"", code=15, level=level_for(15.0), freq=freq, ppm=ppm,
                             symbols=40, absent=True, reason="cut", kind="cut"))
    plan.bursts.append(Burst(b"", code=15, gap=30.0, level=level_for(15.0), freq=-freq, ppm=ppm))
    scenario = Scenario({0: plan})
    scenario.counters += [("CRC_CNT", 0, 0), ("ABT_CNT", 0, 0)]
    scenario.ranges.append(("NOSYNC_CNT", 0, 1, 0xFFFF))
    return scenario


def sc_handoff_wrap(rng, args):
    # More than 65,536 beats of search between two bursts, so the sample
    # index of the search wraps with no clear in between
    plan = Plan(code=5)
    plan.lead = 1.0
    plan.bursts.append(Burst(b"", code=5, level=level_for(15.0)))
    plan.bursts.append(Burst(b"", code=5, gap=270.0, level=level_for(15.0), freq=800.0))
    scenario = Scenario({0: plan}, "deliver")
    scenario.counters += [("ABT_CNT", 0, 0), ("OVR_CNT", 0, 0)]
    return scenario


def sc_reset_mid_search(rng, args):
    plans = {}
    for ch in range(2):
        plan = Plan(code=6 + ch)
        plan.lead = 1.0
        plan.bursts.append(Burst(b"", code=plan.code, gap=40.0, level=level_for(15.0),
                                 freq=float(rng.uniform(-RANGE_HZ, RANGE_HZ))))
        plans[ch] = plan
    scenario = Scenario(plans, "deliver")
    scenario.reset_at = (0, 0, -20)
    zero_counts(scenario, plans, ("ABT_CNT", "OVR_CNT"))
    return scenario


def sc_back_to_back(rng, args):
    plan = Plan(code=6)
    plan.lead = 1.0
    for index, freq in enumerate((2000.0, -2000.0, 2300.0)):
        plan.bursts.append(Burst(payload(rng, 1), code=6, gap=1.0 if index else 0.0,
                                 level=level_for(12.0), freq=freq,
                                 ppm=float(rng.uniform(-RANGE_PPM, RANGE_PPM))))
    scenario = Scenario({0: plan})
    zero_counts(scenario, [0])
    return scenario


# ----------------------------------------------------------------------------
# Error rate and false starts
# ----------------------------------------------------------------------------
def sc_ber(ebn0, channels, frames, length, extremes=False):
    def build(rng, args):
        plans = {}
        for ch in range(channels):
            plan = Plan(code=(ch * 5 + 3) % 16, noise_dbfs=-25.0)
            for index in range(frames):
                if extremes:
                    freq, ppm, offset = corner(ch + index, rng)
                else:
                    (freq, ppm), offset = random_offsets(rng), float(rng.uniform(0, 4))
                plan.bursts.append(Burst(payload(rng, length), code=plan.code,
                                         gap=float(rng.uniform(0.5, 3.0)),
                                         level=level_for(ebn0, -25.0), freq=freq, ppm=ppm,
                                         offset=offset))
            plans[ch] = plan
        scenario = Scenario(plans, "ber")
        scenario.ebn0 = ebn0
        scenario.min_bits = channels * frames * length * 4
        return scenario
    return build


def sc_noise_only(channels, symbols):
    def build(rng, args):
        plans = {}
        for ch in range(channels):
            plan = Plan(code=(ch * 3) % 16)
            plan.length = int(symbols * 256)
            plans[ch] = plan
        scenario = Scenario(plans, "false_start")
        scenario.noise_channels = list(plans)
        return scenario
    return build


# ----------------------------------------------------------------------------
# Channel conditions
# ----------------------------------------------------------------------------
def sc_impulse_preamble(rng, args):
    plans = {}
    for ch in range(2):
        plan = Plan(code=8 + ch)
        plan.lead = 1.0
        freq, ppm = random_offsets(rng)
        burst = Burst(payload(rng, 2), code=plan.code, level=level_for(15.0), freq=freq, ppm=ppm)
        burst.impulses.append((int(rng.integers(8, 40)), 6, 6.0))
        burst.clip = 0
        plan.bursts.append(burst)
        plans[ch] = plan
    scenario = Scenario(plans)
    zero_counts(scenario, plans)
    return scenario


def sc_narrowband(rng, args):
    # Channel 0 carries a strong 9.6 kbaud frame and a neighbour above it,
    # channel 1 a spread burst under a neighbour 10 dB above it.
    plans = {}
    plan = Plan(code=1)
    plan.lead = 2.0
    plan.narrowband.append(Narrowband(payload(rng, 64), gap=2.0, level=-15.0, freq=300.0))
    plan.narrowband.append(Narrowband(payload(rng, 64), gap=10.0, level=-25.0, freq=-1500.0))
    plan.neighbours = [(9600.0, -10.0, 1)]
    plan.length = 120 * 256
    plans[0] = plan
    plan = Plan(code=2)
    plan.lead = 2.0
    freq, ppm = random_offsets(rng)
    plan.bursts.append(Burst(b"", code=2, level=level_for(12.0), freq=freq, ppm=ppm))
    plan.neighbours = [(9600.0, level_for(12.0) + 10.0, -1)]
    plans[1] = plan
    scenario = Scenario(plans, "deliver")
    zero_counts(scenario, plans)
    return scenario


def sc_header_rssi(rng, args):
    # Bursts of 16 to 24 bytes at 10 to 13 dB Eb/N0. Channel 0 sits at the
    # positive offset corner, channels 1, 8 to 11 and 16 to 31 at -40.7 dBFS
    # and 10 dB, and the others are drawn over the range.
    def drawn():
        return (float(rng.uniform(-45.0, -25.0)), float(rng.uniform(10.0, 13.0))) + \
            random_offsets(rng)

    def add(plans, ch, level, ebn0, freq, ppm):
        plan = Plan(code=(5 * ch + 3) % 16, noise_dbfs=level - float(ds_channel.signal_dbfs(
            ebn0, 0.0)))
        plan.lead = float(rng.uniform(1.0, 3.0))
        plan.bursts.append(Burst(payload(rng, int(rng.integers(16, 25))), code=plan.code,
                                 level=level, freq=freq, ppm=ppm,
                                 offset=float(rng.uniform(0, 4))))
        plans[ch] = plan

    plans = {}
    cases = [(-35.0, 13.0, RANGE_HZ, RANGE_PPM), (-40.7, 10.0) + random_offsets(rng)]
    cases += [drawn() for ch in range(2, 8)]
    for ch, case in enumerate(cases):
        add(plans, ch, *case)
    cases = [(-40.7, 10.0) + random_offsets(rng) for ch in range(8, 12)]
    cases += [drawn() for ch in range(12, 16)]
    for ch, case in enumerate(cases, 8):
        add(plans, ch, *case)
    for ch in range(16, 32):
        add(plans, ch, -40.7, 10.0, *random_offsets(rng))
    scenario = Scenario(plans, "deliver")
    zero_counts(scenario, plans, ("OVR_CNT", "ABT_CNT"))
    return scenario


def sc_header_rssi_low(rng, args):
    # Bursts of 16 to 24 bytes at -50 dBFS, the low end of the header bounds.
    # Channels 0 to 3 run at 10 to 13 dB Eb/N0, with the AGC gain set by the
    # noise, and channels 4 to 7 at 20 dB, where the gain is highest.
    plans = {}
    for ch in range(8):
        ebn0 = float(rng.uniform(10.0, 13.0)) if ch < 4 else 20.0
        freq, ppm = random_offsets(rng)
        plan = Plan(code=(3 * ch + 1) % 16, noise_dbfs=-50.0 - float(ds_channel.signal_dbfs(
            ebn0, 0.0)))
        plan.lead = float(rng.uniform(1.0, 3.0))
        plan.bursts.append(Burst(payload(rng, int(rng.integers(16, 25))), code=plan.code,
                                 level=-50.0, freq=freq, ppm=ppm,
                                 offset=float(rng.uniform(0, 4))))
        plans[ch] = plan
    scenario = Scenario(plans, "deliver")
    zero_counts(scenario, plans, ("OVR_CNT", "ABT_CNT"))
    return scenario


def sc_mid_burst_writes(rng, args):
    # Channel 0 changes CODE, channel 1 has its table entry written with the
    # chips it already holds, channel 2 is cleared, all in the payload. Each
    # acts as a clear, so the frame is aborted. Channel 0 then takes a burst
    # with its new entry.
    words = test_codes()
    plans = {}
    for ch in range(3):
        plan = Plan(code=ch + 12)
        plan.noise_dbfs = QUIET_DBFS
        plan.lead = 1.0
        burst = Burst(payload(rng, 8), code=plan.code, level=-25.0, absent=True, reason="clear",
                      freq=float(rng.uniform(-RANGE_HZ, RANGE_HZ)))
        at = 100 + 10 * ch
        if ch == 0:
            burst.writes.append((at, REG_CFG, plan.cfg() & ~0xF0 | (4 << 4)))
        elif ch == 1:
            entry = plan.code
            burst.global_writes.append((at, REG_TABLE + 8 * entry, words[entry] & 0xFFFFFFFF))
        else:
            burst.writes.append((at, REG_CMD, 1))
        plan.bursts.append(burst)
        plans[ch] = plan
    plans[0].bursts.append(Burst(b"", code=4, gap=2.0, level=-25.0))
    scenario = Scenario(plans)
    for ch in plans:
        scenario.counters.append(("ABT_CNT", ch, ABT_CLEAR))
        scenario.counters.append(("CRC_CNT", ch, 0))
    return scenario


def sc_isolation(others, burst_beats=0):
    def build(rng, args):
        channel_rng = np.random.default_rng([args.seed, 5])
        plan = Plan(code=7)
        plan.lead = 1.0
        plan.bursts.append(Burst(payload(channel_rng, 4), code=7, level=level_for(12.0),
                                 freq=1200.0, ppm=50.0, phase=1.0, offset=1.5))
        plans = {5: plan}
        if others != "alone":
            for ch in (4, 6, 7):
                neighbour = Plan(code=7 if ch == 6 else ch, noise_dbfs=None)
                if others == "saturated":
                    neighbour.fill = "saturated"
                elif others == "noise":
                    neighbour.noise_dbfs = NOISE_DBFS
                plans[ch] = neighbour
        scenario = Scenario(plans)
        scenario.compare_channel = 5
        scenario.burst_beats = burst_beats
        scenario.free_channels = [ch for ch in plans if ch != 5]
        zero_counts(scenario, [5])
        return scenario
    return build


# ----------------------------------------------------------------------------
# Flow control and reset
# ----------------------------------------------------------------------------
def sc_overrun(rng, args):
    # Channel 1 carries noise and a run of 600 beats at one per clock, which
    # overruns the 256-beat FIFO. Channel 0's burst comes after the FIFO has
    # drained, so none of its beats meets a full FIFO.
    plans = {}
    plan = Plan(code=2, noise_dbfs=QUIET_DBFS)
    plan.lead = 3.0
    plan.bursts.append(Burst(payload(rng, 4), code=2, level=-25.0))
    plans[0] = plan
    plans[1] = Plan(code=3)
    scenario = Scenario(plans)
    scenario.fast_runs = [(256, 600, 1)]
    scenario.counters += [("CRC_CNT", 0, 0), ("ABT_CNT", 0, 0), ("OVR_CNT", 0, 0)]
    # 600 beats in 600 cycles meet 37 or 38 departures, plus the FIFO's
    # level of 0 or 1 at the start and the slot phase.
    scenario.ranges.append(("OVR_CNT", 1, 600 - 256 - 38 - 2, 600 - 256 - 37 + 1))
    return scenario


def sc_page_overrun(rng, args):
    # The sink stalls from the first frame until the third has found its
    # sync word with both pages held, so the third is dropped and counted.
    plan = Plan(code=9, noise_dbfs=QUIET_DBFS)
    plan.lead = 1.0
    for index in range(3):
        plan.bursts.append(Burst(b"", code=9, gap=1.0, level=-25.0,
                                 absent=index == 2, reason="page"))
    scenario = Scenario({0: plan})
    scenario.sink_stall = 1200000
    scenario.counters += [("OVR_CNT", 0, 1), ("CRC_CNT", 0, 0), ("ABT_CNT", 0, 0)]
    return scenario


def sc_reset_midtraffic(rng, args):
    plans = {}
    for ch in range(2):
        plan = Plan(code=10 + ch, noise_dbfs=QUIET_DBFS)
        plan.lead = 1.0 + ch
        plan.bursts.append(Burst(b"", code=plan.code, level=-25.0))
        plan.bursts.append(Burst(payload(rng, 4), code=plan.code, gap=1.0, level=-25.0))
        plan.bursts.append(Burst(b"", code=plan.code, gap=3.0, level=-25.0))
        plans[ch] = plan
    scenario = Scenario(plans)
    scenario.reset_at = (0, 1, 60)
    zero_counts(scenario, plans)
    return scenario


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
SCENARIOS = {
    "one_clean": sc_one_clean,
    "multi_8": sc_multi(8),
    "multi_16": sc_multi(16, (0, 16)),
    "sync_same_slot_8": sc_sync_same_slot(8),
    "sync_same_slot_128": sc_sync_same_slot(128),
    "acq_corners": sc_acq_corners,
    "acq_10db": sc_acq(4, 4, (0.0, 20.0), 0.0),
    "acq_100": sc_acq(100, 16),
    "acq_400": sc_acq(400, 16),
    "burst_after_noise": sc_burst_after_noise([25.0, 150.0], 2),
    "burst_after_noise_long": sc_burst_after_noise((0.0, 200.0), 16, 4),
    "acq_high_snr": sc_acq_high_snr,
    "burst_after_abandon": sc_burst_after_abandon,
    "back_to_back_bursts": sc_back_to_back,
    "burst_during_false_detection": sc_burst_during_false_detection,
    "lost_lock_track": sc_lost_lock_track,
    "handoff_wrap": sc_handoff_wrap,
    "reset_mid_search": sc_reset_mid_search,
    "ber_short": sc_ber(7.0, 2, 1, 64),
    "noise_short": sc_noise_only(1, 400),
    "noise_long": sc_noise_only(1, 100000),
    "impulse_preamble": sc_impulse_preamble,
    "narrowband": sc_narrowband,
    "mid_burst_writes": sc_mid_burst_writes,
    "hdr_rssi": sc_header_rssi,
    "hdr_rssi_low": sc_header_rssi_low,
    "isolation_A": sc_isolation("idle"),
    "isolation_B": sc_isolation("saturated"),
    "isolation_C": sc_isolation("noise"),
    "isolation_b2b": sc_isolation("alone"),
    "isolation_burst": sc_isolation("alone", 128),
    "acq_ci": sc_acq(10, 10),
    "overrun": sc_overrun,
    "page_overrun": sc_page_overrun,
    "reset_midtraffic": sc_reset_midtraffic,
}
for _ebn0 in (4, 5, 6, 7, 8):
    SCENARIOS["ber_%d" % _ebn0] = sc_ber(float(_ebn0), 8, 3, 64)
SCENARIOS["ber_7_extremes"] = sc_ber(7.0, 8, 3, 64, extremes=True)

import scenarios_ds_header  # noqa: E402

SCENARIOS.update(scenarios_ds_header.scenarios(sys.modules[__name__]))
