#!/usr/bin/env python3
# ============================================================================
# run_ds_model.py : acquisition figures of the Mintaka-DS model
# ============================================================================

import argparse
import os

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")
import sys
import time
from multiprocessing import Pool

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import ds_channel  # noqa: E402
import ds_search   # noqa: E402

SPS = ds_channel.SAMPLES_PER_SYMBOL
HYPS = ds_search.PERIOD                  # hypotheses per symbol
BIN_HZ = 75.0
RANGE_HZ = 2400.0
RANGE_PPM = 100.0
PULL_RANGE_HZ = 75.0                     # carrier error the pull-in estimate resolves

# A detection must leave the pull-in (8 prompts and 2 settling symbols) and
# the synchronizer's dotting run of 8 symbols inside the 64-symbol preamble.
DEADLINE = ds_channel.PREAMBLE_SYMBOLS - 18

# Symbols from a false handoff to the return to SEARCH when the tracking
# model's own figures are not drawn
BLIND = 15

LEAD = (0.0, 200.0)
TRACK_SYMBOLS = ds_channel.SYNC_END_SYMBOL + 1 + 24
EARLIER_GAP = (0.0, 8.0)


# ----------------------------------------------------------------------------
# Trials
# ----------------------------------------------------------------------------
def draw_trials(count, ebn0_db, seed, mix=True, lead=LEAD):
    """Conditions of each burst.

    With mix, every tenth burst sits at a corner (+-2.4 kHz, +-100 ppm, code a
    quarter chip off the line's grid), every tenth follows a false detection
    and every tenth follows an earlier burst with the opposite carrier.
    """
    rng = np.random.default_rng(seed)
    words = ds_channel.codes()
    trials = []
    for index in range(count):
        kind = ("corner", "after_false", "after_burst", "plain", "plain", "plain", "plain",
                "plain", "plain", "plain")[index % 10] if mix else "plain"
        trial = dict(index=index, kind=kind, ebn0=ebn0_db, seed=int(rng.integers(1 << 31)),
                     word=words[int(rng.integers(len(words)))],
                     freq=rng.uniform(-RANGE_HZ, RANGE_HZ), ppm=rng.uniform(-RANGE_PPM, RANGE_PPM),
                     lead=rng.uniform(*lead), phase=rng.uniform(0, 2 * np.pi))
        if kind == "corner":
            trial["freq"] = RANGE_HZ * rng.choice([-1.0, 1.0])
            trial["ppm"] = RANGE_PPM * rng.choice([-1.0, 1.0])
            trial["quarter"] = True
        if kind == "after_false":
            trial["forced"] = rng.uniform(0.0, 1.0)
        if kind == "after_burst":
            trial["lead"] = rng.uniform(0.0, 20.0)
            trial["gap"] = rng.uniform(*EARLIER_GAP)
            trial["earlier_freq"] = -trial["freq"]
        trials.append(trial)
    return trials


def earlier_symbols():
    """Symbols of an earlier frame with an empty payload."""
    return len(ds_channel.frame_bits(b""))


def synthesize(trial, symbols):
    """Input of one trial and its target burst; symbols bounds what is sent."""
    rng = np.random.default_rng(trial["seed"])
    span = ds_channel.channel.PULSE_SPAN * ds_channel.SAMPLES_PER_CHIP
    bursts = []
    start = trial["lead"] * SPS + span
    if trial.get("quarter"):
        tc = ds_channel.SAMPLES_PER_CHIP / (1 + trial["ppm"] * 1e-6)
        # aligned beat 16 + start + (64 s + 63) Tc odd at symbol 10, so the
        # aligned line sample falls half way between two
        aligned = start + ds_channel.FILTER_DELAY + (64 * 10 + 63) * tc
        start += 2.0 * np.floor(aligned / 2.0) + 1.0 - aligned
    if trial["kind"] == "after_burst":
        earlier = ds_channel.make_burst(rng, trial["word"], trial["ebn0"], trial["earlier_freq"],
                                        trial["ppm"], start, payload=b"")
        bursts.append(earlier)
        trial["earlier_end"] = earlier.centre(len(earlier.symbols) - 1) + ds_channel.FILTER_DELAY
        start = earlier.centre(len(earlier.symbols)) + trial["gap"] * SPS
    target = ds_channel.make_burst(rng, trial["word"], trial["ebn0"], trial["freq"], trial["ppm"],
                                   start, phase=trial["phase"], symbols=symbols)
    bursts.append(target)
    trial["start"] = target.start
    length = int(target.start + (symbols + 2) * SPS)
    x, _ = ds_channel.synthesize(length, bursts, rng)
    return x, target


# ----------------------------------------------------------------------------
# Search with the channel's control
# ----------------------------------------------------------------------------
class Control:
    """Handoffs judged against the truth, false ones blind the channel."""

    def __init__(self, trials, targets, blind=None, seed=0):
        count = len(trials)
        self.trials = trials
        self.targets = targets
        self.blind_symbols = np.array([BLIND]) if blind is None else np.asarray(blind)
        self.rng = np.random.default_rng(seed)
        self.reacq_at = np.full(count, -1)
        self.forced_at = np.full(count, -1)
        self.events = [[] for _ in range(count)]
        self.success = [None] * count
        self.blinded = np.zeros(count)
        for row, trial in enumerate(trials):
            if targets[row] is None:
                continue
            if "forced" in trial:
                # the false handoff falls within its blind time before the burst
                blind = self.draw()
                self.forced_at[row] = int((trial["start"] - trial["forced"] * blind * SPS) / 2)
            if "earlier_end" in trial:
                self.forced_at[row] = ds_search.WINDOW
                self.reacq_at[row] = int(trial["earlier_end"] / 2) + HYPS

    def draw(self):
        """Blind time of one false detection, hypotheses."""
        return int(self.rng.choice(self.blind_symbols) * HYPS)

    def judge(self, row, detection):
        target = self.targets[row]
        t = detection["t"]
        if target is None or 2 * t - ds_channel.FILTER_DELAY < target.start:
            return "noise", None
        truth = target.code_phase(2 * t)
        phase_error = np.mod(detection["phase"] - truth + 64, 128) - 64
        freq_error = detection["bin"] * BIN_HZ - target.freq_hz
        symbol = (2 * t - ds_channel.FILTER_DELAY - target.start) / SPS
        info = dict(phase_error=phase_error, freq_error=freq_error, symbol=symbol, t=t,
                    looks=detection["looks"], bin=detection["bin"], phase=detection["phase"])
        good = abs(phase_error) <= 1.0 and abs(freq_error) <= PULL_RANGE_HZ
        return ("hit" if good else "wrong"), info

    def __call__(self, search, t, detected):
        for row in np.flatnonzero(detected):
            kind, info = self.judge(row, search.detections[row][-1])
            blind = 0 if kind == "hit" else self.draw()
            self.events[row].append((t, kind, info, blind))
            if kind == "hit":
                self.success[row] = info
            else:
                self.reacq_at[row] = t + blind
                self.blinded[row] += blind
        forced = self.forced_at == t
        if forced.any():
            search.searching[forced] = False
            for row in np.flatnonzero(forced & (self.reacq_at < t)):
                self.reacq_at[row] = t + self.draw()
        return self.reacq_at == t + 1


def run_batch(job):
    """Search one batch of trials; returns per-trial summaries per variant.

    A variant is (exact, constants). Variants of the same quantizer and power
    shifts share their powers.
    """
    trials, variants, symbols, noise_symbols, tracking, blind = job
    block = int(16 * SPS)
    if noise_symbols:
        rng = np.random.default_rng(trials[0]["seed"])
        targets = [None] * len(trials)
        width = int(noise_symbols * SPS)
        stop = width // 2

        def source(begin, end):
            return np.stack([ds_channel.synthesize(end - begin, [], rng)[0] for _ in trials])
    else:
        pairs = [synthesize(trial, symbols) for trial in trials]
        width = max(len(p[0]) for p in pairs)
        x = np.stack([np.pad(p[0], (0, width - len(p[0]))) for p in pairs])
        targets = [p[1] for p in pairs]
        stop = min(width // 2, int(max(t["start"] for t in trials) / 2) + (DEADLINE + 1) * HYPS)

        def source(begin, end):
            return x[:, begin:end]
    words = [t["word"] for t in trials]
    searches = [ds_search.Search(len(trials), words, constants, exact=exact)
                for exact, constants in variants]
    controls = [Control(trials, targets, blind, trials[0]["seed"]) for _ in variants]
    if noise_symbols:
        for search in searches:
            search.statistics = []
    groups = {}
    for number, search in enumerate(searches):
        key = (search.exact, search.k["q_shift"], search.k["power_shift"])
        groups.setdefault(key, []).append(number)
    runners = [ds_search.Runner([searches[n] for n in numbers], [controls[n] for n in numbers])
               for numbers in groups.values()]
    agc = []
    fed = min(width, 2 * stop + 2)
    for begin in range(0, fed, block):
        x_block = source(begin, min(begin + block, fed))
        for runner in runners:
            runner.feed(x_block, stop)
        agc.append(runners[0].front.agc)
    if tracking:
        # the AGC runs on through the sync word for the tracking model
        for begin in range(fed, width, block):
            runners[0].front(source(begin, min(begin + block, width)))
            agc.append(runners[0].front.agc)
        acquired = track_hits(trials, targets, controls[0], searches[0],
                              np.concatenate(agc, axis=1))
    results = []
    for search, control in zip(searches, controls):
        statistics = (np.concatenate(search.statistics) if search.statistics
                      else np.zeros(0))
        results.append([dict(kind=trial["kind"], events=control.events[row],
                             statistics=statistics if row == 0 else None,
                             acquired=acquired[row] if tracking else None,
                             success=control.success[row], start=trial.get("start"),
                             handoffs=search.detections[row],
                             searched=(stop - ds_search.WINDOW - control.blinded[row]) / HYPS)
                        for row, trial in enumerate(trials)])
    return results


def track_hits(trials, targets, control, search, agc):
    """Sync found by the tracking model from each hit's handoff."""
    import ds_track
    rows = [row for row in range(len(trials)) if control.success[row] is not None
            and control.success[row]["symbol"] <= DEADLINE]
    acquired = np.zeros(len(trials), dtype=bool)
    if not rows:
        return acquired
    hits = [control.success[row] for row in rows]
    handoff = dict(index=np.array([2 * h["t"] + 2 for h in hits]),
                   phase=np.array([h["phase"] for h in hits]),
                   bin=np.array([h["bin"] for h in hits]))
    truth = dict(freq_hz=np.array([targets[row].freq_hz for row in rows]),
                 chip0=np.array([targets[row].start + ds_channel.FILTER_DELAY for row in rows]),
                 chip_period=np.array([targets[row].chip_period() for row in rows]))
    remaining = max(TRACK_SYMBOLS - h["symbol"] for h in hits) + 2
    out = ds_track.track(agc[rows], handoff, search.code[rows], remaining, truth=truth)
    acquired[rows] = out["sync"]
    return acquired


def run_point(trials, variants=((True, None),), batch=100, workers=4, symbols=None,
              noise_symbols=0, tracking=False, blind=None):
    """Results of every variant, one list of per-trial summaries each.

    With tracking, the first variant's hits are tracked from their handoff
    by the tracking model, and a burst is acquired when its sync word is
    found.
    """
    symbols = symbols or (TRACK_SYMBOLS if tracking else DEADLINE + 4)
    order = sorted(trials, key=lambda t: t["lead"])
    jobs = [(order[k:k + batch], variants, symbols, noise_symbols, tracking, blind)
            for k in range(0, len(order), batch)]
    with Pool(workers) as pool:
        parts = pool.map(run_batch, jobs)
    return [[r for part in parts for r in part[number]] for number in range(len(variants))]


# ----------------------------------------------------------------------------
# Losses of the search
# ----------------------------------------------------------------------------
def cell_ratios(trials, constants=None):
    """P at the true cell over the noise expectation 4 E, per look.

    Variants: float transform of the unquantized line, float transform of
    the quantized line and the integer transform. Looks are taken at the
    aligned hypothesis nearest the truth and the bin nearest the carrier,
    symbols 8 to 39 of the preamble.
    """
    pairs = [synthesize(trial, DEADLINE) for trial in trials]
    width = max(len(p[0]) for p in pairs)
    x = np.stack([np.pad(p[0], (0, width - len(p[0]))) for p in pairs])
    m = ds_search.front_end(x)
    search = ds_search.Search(len(trials), [t["word"] for t in trials], constants)
    shift = search.k["q_shift"]
    windows, cells = [], []
    for row, (_, burst) in enumerate(pairs):
        tc = burst.chip_period()
        for symbol in range(8, 40):
            t = int(np.round((burst.start + ds_channel.FILTER_DELAY + (64 * symbol + 63) * tc) / 2))
            windows.append(m[row, 2 * (t - ds_search.WINDOW + 1):2 * t + 1:4] * search.code[row])
            cells.append(int(np.round(burst.freq_hz / BIN_HZ)) + ds_search.BIN_MAX)
    windows = np.array(windows)
    cells = np.array(cells)
    rows = np.arange(len(cells))
    out = []
    for d in (windows / (1 << shift), ds_search.quantize(windows, shift)):
        power, energy = ds_search.powers_float(d)
        out.append(power[rows, cells] / (4.0 * energy))
    d = ds_search.quantize(windows, shift)
    power, energy = ds_search.powers_int(np.ascontiguousarray(d.real.T).astype(np.int32),
                                         np.ascontiguousarray(d.imag.T).astype(np.int32),
                                         search.k["power_shift"])
    out.append(power[cells, rows] * float(1 << search.k["power_shift"]) / (4.0 * energy))
    return np.array(out)


def loss_db(a, b):
    return 10.0 * np.log10((np.mean(a) - 1.0) / (np.mean(b) - 1.0))


def pulse_losses():
    """Scalloping and half-chip grid losses of a look, dB (worst, mean)."""
    n = np.arange(ds_search.CHIPS)
    offsets = np.linspace(-0.5, 0.5, 201)
    scallop = np.array([abs(np.exp(2j * np.pi * f * n / 128).sum()) ** 2 for f in offsets])
    scallop_db = 10 * np.log10(scallop / ds_search.CHIPS ** 2)
    fine = 64
    t = np.arange(-12 * fine, 12 * fine + 1) / fine
    pulse = ds_channel.channel.rrc(t)
    combined = np.convolve(pulse, pulse) / np.sum(pulse ** 2)
    centre = len(combined) // 2
    quarter = np.arange(-fine // 4, fine // 4 + 1)
    grid_db = 20 * np.log10(np.abs(combined[centre + quarter]))
    return (-scallop_db.min(), -scallop_db.mean()), (-grid_db.min(), -grid_db.mean())


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
def detection_figures(results, deadline=DEADLINE):
    """Detection rate and the split of the misses."""
    total = len(results)
    hits = [r for r in results if r["success"] is not None and r["success"]["symbol"] <= deadline]
    missed = [r for r in results if r not in hits]
    blind = [r for r in missed if r["kind"] == "after_false"
             or any(2 * (t + blind) >= r["start"] for t, kind, _, blind in r["events"]
                    if kind != "hit")]
    symbols = np.array([r["success"]["symbol"] for r in hits])
    phase = np.array([abs(r["success"]["phase_error"]) for r in hits])
    freq = np.array([abs(r["success"]["freq_error"]) for r in hits])
    return dict(total=total, hits=len(hits), missed=len(missed), blind=len(blind),
                late=len(missed) - len(blind), symbols=symbols, phase=phase, freq=freq,
                wrong=sum(1 for r in results for _, kind, _, _ in r["events"] if kind == "wrong"),
                wrong_phase=sum(1 for r in results for _, kind, info, _ in r["events"]
                                if kind == "wrong" and abs(info["phase_error"]) > 1.0),
                noise=sum(1 for r in results for _, kind, _, _ in r["events"] if kind == "noise"),
                wrong_worst=max([abs(info["phase_error"]) for r in results
                                 for _, kind, info, _ in r["events"] if kind == "wrong"],
                                default=0.0))


def percentile(values, q):
    return float(np.percentile(values, q)) if len(values) else float("nan")


def noise_handoffs(count, seed):
    """Tracking model on handoffs into noise: frame starts and blind time."""
    import ds_track
    point = ds_track.run_point(seed, count, 10.0, noise_only=True, run_symbols=160)
    return point["sync"], point["end_symbol"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--quick", action="store_true", help="smoke run of about 2 minutes")
    parser.add_argument("--workers", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", choices=("acquisition", "noise", "strong", "losses"),
                        help="one group of figures")
    args = parser.parse_args()
    began = time.time()
    quick = args.quick
    bursts = 100 if quick else 1000
    noise_channels, noise_symbols = (40, 250) if quick else (640, 1000)
    strong = 40 if quick else 300
    workers = args.workers

    print("Mintaka-DS code search model (make ds-model)")
    print("Constants: %s" % ds_search.read_defs())
    print()

    # blind time of a false detection, from the tracking model
    if args.only in (None, "acquisition", "noise", "strong"):
        frames, blind = noise_handoffs(40 if quick else 400, args.seed)
    if args.only in (None, "acquisition"):
        acquisition(args.seed, bursts, blind, workers)
    if args.only in (None, "noise"):
        noise_figures(args.seed, noise_channels, noise_symbols, blind, frames, workers)
    if args.only in (None, "strong"):
        strong_figures(args.seed, strong, blind, workers)
    if args.only in (None, "losses"):
        loss_figures(args.seed, quick, workers)
    print("Run time %.0f s" % (time.time() - began))


def acquisition(seed, bursts, blind, workers):
    """Detection, misses, acquisition and handoff errors at 10 dB."""
    trials = draw_trials(bursts, 10.0, seed)
    exact, floating = run_point(trials, ((True, None), (False, None)), workers=workers,
                                tracking=True, blind=blind)
    f = detection_figures(exact)
    g = detection_figures(floating)
    acquired = sum(bool(r["acquired"]) for r in exact)
    print("Bursts at 10 dB Eb/N0 (+-2.4 kHz, +-100 ppm, 0 to 200 noise symbols ahead): %d"
          % f["total"])
    print("  detected at the right cell by symbol %d   integer %6.2f %%   float %6.2f %%"
          % (DEADLINE, 100.0 * f["hits"] / f["total"], 100.0 * g["hits"] / g["total"]))
    print("  missed, late detection                  %4d" % f["late"])
    print("  missed, blind after a false detection   %4d" % f["blind"])
    print("  detections at a wrong cell              %4d (%d off in code phase)"
          % (f["wrong"], f["wrong_phase"]))
    print("  false detections on the noise ahead     %4d" % f["noise"])
    print("  acquired (sync word found by the tracking model)  %6.2f %%"
          % (100.0 * acquired / f["total"]))
    for kind in ("corner", "after_false", "after_burst", "plain"):
        part = [r for r in exact if r["kind"] == kind]
        h = detection_figures(part)
        print("  %-12s detected %4d of %4d, acquired %4d" % (
            kind, h["hits"], h["total"], sum(bool(r["acquired"]) for r in part)))
    print("  detection symbol, median / 99th / max   %.1f / %.1f / %.1f"
          % (percentile(f["symbols"], 50), percentile(f["symbols"], 99), np.max(f["symbols"])))
    print("  handoff |code error| 99th               %.2f half chips" % percentile(f["phase"], 99))
    print("  handoff |carrier error| 99th            %.1f Hz" % percentile(f["freq"], 99))
    print()


def noise_figures(seed, noise_channels, noise_symbols, blind, frames, workers):
    """False detections on noise and the false frame starts they cause."""
    noise = [dict(index=k, kind="noise", ebn0=None, seed=seed * 7919 + k,
                  word=ds_channel.codes()[k % 16], lead=0.0) for k in range(noise_channels)]
    results = run_point(noise, workers=workers, batch=max(1, noise_channels // workers),
                        noise_symbols=noise_symbols, blind=blind)[0]
    count = sum(len(r["handoffs"]) for r in results)
    searched = sum(r["searched"] for r in results)
    rate = count / searched
    print("Noise only: %d false detections in %.0f searched symbols, %.2e per symbol"
          % (count, searched, rate))
    print("  tracking model on %d noise handoffs: %d frame starts, back in SEARCH after"
          " median %.0f, 99th %.0f symbols" % (len(frames), frames.sum(), np.median(blind),
                                               percentile(blind, 99)))
    starts = max(frames.sum(), 3) / len(frames)
    print("  false frame starts per 100,000 noise symbols  %s %.2e (%.2e x %.4f x 1e5)"
          % ("below" if frames.sum() < 3 else "about", rate * starts * 1e5, rate, starts))
    print()


def strong_figures(seed, strong, blind, workers):
    """Handoffs of strong bursts (code sidelobes)."""
    for esn0 in (20.0, 30.0, 40.0):
        trials = draw_trials(strong, esn0, seed + int(esn0), mix=False, lead=(0.0, 10.0))
        results = run_point(trials, workers=workers, batch=max(1, strong // workers),
                            blind=blind)[0]
        h = detection_figures(results)
        print("Bursts at %.0f dB Es/N0: %d of %d handed off at the true cell, %d at a wrong cell"
              " (%d off in code phase, at most %.2f half chips), |code error| 99th %.2f half chips"
              % (esn0, h["hits"], h["total"], h["wrong"], h["wrong_phase"], h["wrong_worst"],
                 percentile(h["phase"], 99)))
    print()


def loss_figures(seed, quick, workers):
    """Loss of the search by item."""
    trials = draw_trials(40 if quick else 200, 10.0, seed + 99, mix=False, lead=(0.0, 2.0))
    with Pool(workers) as pool:
        parts = pool.map(cell_ratios, [trials[k::workers] for k in range(workers)])
    ratios = np.concatenate(parts, axis=1)
    (scallop_worst, scallop_mean), (grid_worst, grid_mean) = pulse_losses()
    print("Search losses at 10 dB Eb/N0, dB (worst / mean over the offset)")
    print("  line quantization (4 bits)      %.2f" % loss_db(ratios[0], ratios[1]))
    print("  FFT word lengths and rounding   %.2f" % loss_db(ratios[1], ratios[2]))
    print("  integer against float           %.2f" % loss_db(ratios[0], ratios[2]))
    print("  scalloping                      %.2f / %.2f" % (scallop_worst, scallop_mean))
    print("  half-chip grid                  %.2f / %.2f" % (grid_worst, grid_mean))
    print()


if __name__ == "__main__":
    main()
