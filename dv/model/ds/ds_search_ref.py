#!/usr/bin/env python3
# ============================================================================
# ds_search_ref.py : integer reference model of the DS code search
# ============================================================================
"""Bit-exact model of the code search of Mintaka-DS, written from the
acquisition and despreading algorithm, section 2 (code search). Every
constant is read from rtl/mtk_ds_defs.vh and rtl/mtk_defs.vh when the model
is built, so retuned values need no change here."""

import collections
import math
import os
import re

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(
    os.path.abspath(__file__)))))
DEFINE_FILES = ("rtl/mtk_defs.vh", "rtl/mtk_ds_defs.vh")
ENTRY_COMPARE_W = 20


# ============================================================================
# Defines
# ============================================================================
def read_defines(root=ROOT):
    """Integer defines as int, field defines as (msb, lsb)."""
    values = {}
    pattern = re.compile(r"^\s*`define\s+(\w+)\s+(.*?)\s*(//.*)?$")
    for name in DEFINE_FILES:
        with open(os.path.join(root, name)) as handle:
            for line in handle:
                match = pattern.match(line)
                if not match:
                    continue
                key, text = match.group(1), match.group(2).strip()
                field = re.fullmatch(r"(\d+)\s*:\s*(\d+)", text)
                sized = re.fullmatch(r"\d*'[sS]?([dDhHbB])([0-9a-fA-F_]+)", text)
                if field:
                    values[key] = (int(field.group(1)), int(field.group(2)))
                elif sized:
                    base = {"d": 10, "h": 16, "b": 2}[sized.group(1).lower()]
                    values[key] = int(sized.group(2).replace("_", ""), base)
                elif re.fullmatch(r"\d+", text):
                    values[key] = int(text)
    return values


class Config:
    """The constants of the search under short names."""

    def __init__(self, root=ROOT):
        d = read_defines(root)
        self.defines = d
        self.chips = d["MTK_DS_CHIPS"]
        self.q_max = d["MTK_DS_Q_MAX"]
        self.q_shift = d["MTK_DS_Q_SHIFT"]
        self.q_w = d["MTK_DS_Q_W"]
        self.line_len = d["MTK_DS_LINE_LEN"]
        self.phase_w = d["MTK_DS_PHASE_W"]
        self.fill_w = d["MTK_DS_FILL_W"]
        self.tw_frac = d["MTK_DS_TW_FRAC"]
        self.tw_w = d["MTK_DS_TW_W"]
        self.stage_w = {"a": d["MTK_DS_FFT_IN_W"], "A1": d["MTK_DS_FFT_S1_W"],
                        "B1": d["MTK_DS_FFT_T1_W"], "A2": d["MTK_DS_FFT_S2_W"],
                        "B2": d["MTK_DS_FFT_T2_W"], "X": d["MTK_DS_FFT_OUT_W"]}
        self.energy_w = d["MTK_DS_ENERGY_W"]
        self.bin_w = d["MTK_DS_BIN_W"]
        self.bin_max = d["MTK_DS_BIN_MAX"]
        self.lanes = d["MTK_DS_LANES"]
        self.power_w = d["MTK_DS_POWER_W"]
        self.power_shift = d["MTK_DS_POWER_SHIFT"]
        self.cands = d["MTK_DS_CANDS"]
        self.looks_m = d["MTK_DS_LOOKS"]
        self.looks_w = d["MTK_DS_LOOKS_W"]
        self.handoff_looks = d["MTK_DS_HANDOFF_LOOKS"]
        # no define means no margin, the rule without the entry shift
        self.entry_shift = d.get("MTK_DS_ENTRY_SHIFT", 0)
        self.sum_w = d["MTK_DS_SUM_W"]
        self.floor_frac = d["MTK_DS_FLOOR_FRAC"]
        self.floor_w = d["MTK_DS_FLOOR_W"]
        self.floor_leak = d["MTK_DS_FLOOR_LEAK"]
        self.thresh_w = d["MTK_DS_THRESH_W"]
        self.thresh_frac = d["MTK_DS_THRESH_FRAC"]
        self.code_sel_w = d["MTK_DS_CODE_SEL_W"]
        self.codes = d["MTK_DS_CODES"]
        self.tag_w = d["MTK_DS_TAG_W"]
        self.sidx_w = d["MTK_SIDX_W"]
        self.fields = {name: d[name] for name in d if isinstance(d[name], tuple)
                       or name.startswith(("MTK_DS_ROW_", "MTK_DS_CAND_", "MTK_TAG_"))}
        self.row_w = d["MTK_DS_ROW_W"]
        self.cand_w = d["MTK_DS_CAND_W"]
        self.cand_lsb = d["MTK_DS_ROW_CAND_LSB"]
        self.places = {}
        for name in d:
            if name.startswith(("MTK_DS_ROW_", "MTK_DS_CAND_")) and \
                    name not in ("MTK_DS_ROW_W", "MTK_DS_CAND_W", "MTK_DS_ROW_CAND_LSB"):
                msb, lsb = self.field(name)
                self.places[name] = (lsb, msb - lsb + 1)
        self.fill_full = (1 << self.fill_w) - 1
        self.t_mod = 1 << (self.sidx_w - 1)
        self.phase_mod = 1 << self.phase_w
        self.sum_max = (1 << self.sum_w) - 1
        self.power_max = (1 << self.power_w) - 1

    def field(self, name):
        value = self.defines[name]
        return value if isinstance(value, tuple) else (value, value)


# ============================================================================
# Tag
# ============================================================================
def tag_get(cfg, tag, name):
    msb, lsb = cfg.field(name)
    return (tag >> lsb) & ((1 << (msb - lsb + 1)) - 1)


def tag_set(cfg, tag, name, value):
    msb, lsb = cfg.field(name)
    mask = ((1 << (msb - lsb + 1)) - 1) << lsb
    return (tag & ~mask) | ((value << lsb) & mask)


def make_tag(cfg, channel, sidx, clr=0, reacq=0, code=0, thresh=0, extra=0):
    tag = extra
    tag = tag_set(cfg, tag, "MTK_TAG_CH", channel)
    tag = tag_set(cfg, tag, "MTK_TAG_SIDX", sidx)
    tag = tag_set(cfg, tag, "MTK_TAG_CLR", clr)
    tag = tag_set(cfg, tag, "MTK_TAG_REACQ", reacq)
    tag = tag_set(cfg, tag, "MTK_DS_TAG_CODE", code)
    tag = tag_set(cfg, tag, "MTK_DS_TAG_THRESH", thresh)
    return tag


# ============================================================================
# Arithmetic
# ============================================================================
def quantize(cfg, m):
    """Line sample of one matched-filter component."""
    q = (m + (1 << (cfg.q_shift - 1))) >> cfg.q_shift
    return max(-cfg.q_max, min(cfg.q_max, q))


def round_half_up(v):
    return int(math.floor(v + 0.5))


def twiddle(cfg, e, n):
    scale = 1 << cfg.tw_frac
    angle = 2.0 * math.pi * e / n
    return round_half_up(scale * math.cos(angle)), round_half_up(-scale * math.sin(angle))


def rescale(cfg, v):
    """R(v): round a twiddle product back by the twiddle fraction."""
    return (v + (1 << (cfg.tw_frac - 1))) >> cfg.tw_frac


def check_width(name, values, bits):
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    if values.min() < low or values.max() > high:
        raise OverflowError(f"{name} outside {bits} bits: {values.min()} .. {values.max()}")


MINUS_J = np.array([1, -1j, -1, 1j])


class Twiddles:
    def __init__(self, cfg):
        self.w64 = np.array([twiddle(cfg, e, 64) for e in range(64)], dtype=np.int64)
        self.w128 = np.array([twiddle(cfg, e, 128) for e in range(128)], dtype=np.int64)
        for table in (self.w64, self.w128):
            check_width("twiddle", table, cfg.tw_w)
        digit = np.arange(4)
        w64 = self.w64[:, 0] + 1j * self.w64[:, 1]
        k1, k2, n3 = np.meshgrid(digit, digit, digit, indexing="ij")
        self.rotate = MINUS_J[np.outer(digit, digit) % 4]
        self.stage1 = w64[(4 * np.outer(digit, digit)) % 64][:, :, None]
        self.stage2 = w64[(n3 * (k1 + 4 * k2)) % 64]


def complex_product(cfg, re, im, w):
    """R((re + j im)(wr + j wi)) per component, w rows (wr, wi)."""
    wr, wi = w[..., 0], w[..., 1]
    return rescale(cfg, re * wr - im * wi), rescale(cfg, re * wi + im * wr)


# ============================================================================
# FFT
# ============================================================================
# Complex values are held as complex128 whose parts are integers. Every sum
# and product stays far below 2^53, so the arithmetic is exact, and R() floors
# each part separately.
def rescale_complex(cfg, v):
    scale = float(1 << cfg.tw_frac)
    half = float(1 << (cfg.tw_frac - 1))
    return np.floor((v.real + half) / scale) + 1j * np.floor((v.imag + half) / scale)


def check_complex(name, v, bits):
    check_width(name, v.real.astype(np.int64), bits)
    check_width(name, v.imag.astype(np.int64), bits)


def fft64(cfg, tw, ar, ai):
    """Radix-4 decimation in frequency of the algorithm, integer roundings."""
    check_width("a", ar, cfg.stage_w["a"])
    check_width("a", ai, cfg.stage_w["a"])
    a = (ar + 1j * ai).reshape(4, 4, 4)
    rotate = tw.rotate

    # stage 1, [k1, n2, n3]
    a1 = np.einsum("kn,nbc->kbc", rotate, a)
    check_complex("A1", a1, cfg.stage_w["A1"])
    b1 = rescale_complex(cfg, a1 * tw.stage1)
    check_complex("B1", b1, cfg.stage_w["B1"])

    # stage 2, [k1, k2, n3]
    a2 = np.einsum("mn,knc->kmc", rotate, b1)
    check_complex("A2", a2, cfg.stage_w["A2"])
    b2 = rescale_complex(cfg, a2 * tw.stage2)
    check_complex("B2", b2, cfg.stage_w["B2"])

    # stage 3, X(k1 + 4 k2 + 16 k3)
    x = np.einsum("pn,kmn->pmk", rotate, b2).reshape(64)
    check_complex("X", x, cfg.stage_w["X"])
    return x.real.astype(np.int64), x.imag.astype(np.int64)


def code_chips(cfg, word):
    return np.array([1 - 2 * ((word >> n) & 1) for n in range(cfg.chips)], dtype=np.int64)


def half_hypothesis(cfg, tw, x_i, x_q, word, half):
    """Kept bins [(k, P)] sorted by k, and the window energy E."""
    chips = code_chips(cfg, word)
    d_i = x_i * chips
    d_q = x_q * chips
    energy = int((d_i * d_i + d_q * d_q).sum())
    if energy >= (1 << cfg.energy_w):
        raise OverflowError(f"E outside {cfg.energy_w} bits: {energy}")
    if half == 0:
        a_re, a_im = 2 * d_i, 2 * d_q
    else:
        a_re, a_im = complex_product(cfg, 2 * d_i, 2 * d_q, tw.w128[np.arange(64)])
    x_re, x_im = fft64(cfg, tw, a_re, a_im)
    power = np.minimum((x_re * x_re + x_im * x_im) >> cfg.power_shift, cfg.power_max)
    signed = np.where(np.arange(64) < 32, np.arange(64), np.arange(64) - 64)
    k = 2 * signed + half
    kept = np.flatnonzero(np.abs(k) <= cfg.bin_max)
    bins = sorted(zip(k[kept].tolist(), power[kept].tolist()))
    return bins, energy


def best_bin(bins):
    """Highest P, lowest k among equals."""
    best_k, best_p = None, -1
    for k, p in bins:
        if p > best_p or (p == best_p and k < best_k):
            best_k, best_p = k, p
    return best_p, best_k


def look_part(bins, centre):
    return max([p for k, p in bins if abs(k - centre) <= 1], default=0)


# ============================================================================
# Channel state, one bank row
# ============================================================================
class Candidate:
    def __init__(self):
        self.valid = 0
        self.phase = 0
        self.bin = 0
        self.sum = 0
        self.looks = 0
        self.even = 0

    def copy(self):
        other = Candidate()
        other.__dict__.update(self.__dict__)
        return other


class Row:
    def __init__(self, cfg):
        self.searching = 1
        self.half_open = 0
        self.floor_ok = 0
        self.fill = 0
        self.floor = 0
        self.even_p = 0
        self.even_k = 0
        self.cands = [Candidate() for _ in range(cfg.cands)]

    def copy(self, cfg):
        other = Row(cfg)
        for name in ("searching", "half_open", "floor_ok", "fill", "floor", "even_p", "even_k"):
            setattr(other, name, getattr(self, name))
        other.cands = [c.copy() for c in self.cands]
        return other


def put(cfg, word, name, value, base=0):
    lsb, width = cfg.places[name]
    assert -(1 << width) < value < (1 << width), (name, value)
    return word | ((value & ((1 << width) - 1)) << (base + lsb))


def pack_row(cfg, row):
    word = 0
    word = put(cfg, word, "MTK_DS_ROW_SEARCHING", row.searching)
    word = put(cfg, word, "MTK_DS_ROW_HALF_OPEN", row.half_open)
    word = put(cfg, word, "MTK_DS_ROW_FLOOR_OK", row.floor_ok)
    word = put(cfg, word, "MTK_DS_ROW_FILL", row.fill)
    word = put(cfg, word, "MTK_DS_ROW_FLOOR", row.floor)
    word = put(cfg, word, "MTK_DS_ROW_EVEN_P", row.even_p)
    word = put(cfg, word, "MTK_DS_ROW_EVEN_K", row.even_k)
    for index, cand in enumerate(row.cands):
        base = cfg.cand_lsb + index * cfg.cand_w
        word = put(cfg, word, "MTK_DS_CAND_PHASE", cand.phase, base)
        word = put(cfg, word, "MTK_DS_CAND_BIN", cand.bin, base)
        word = put(cfg, word, "MTK_DS_CAND_SUM", cand.sum, base)
        word = put(cfg, word, "MTK_DS_CAND_LOOKS", cand.looks, base)
        word = put(cfg, word, "MTK_DS_CAND_EVEN", cand.even, base)
    assert word < (1 << cfg.row_w)
    return word


# ============================================================================
# Search
# ============================================================================
class SearchModel:
    """Feed beats in slot order with step(); each returns the beat's results."""

    def __init__(self, cfg, codes):
        self.cfg = cfg
        self.tw = Twiddles(cfg)
        self.codes = list(codes)
        self.rows = {}
        self.lines = {}
        self.count_at = {}
        self.beat = 0
        self.hits = collections.Counter()

    # ------------------------------------------------------------------------
    # Line
    # ------------------------------------------------------------------------
    def write_line(self, channel, t, mf_i, mf_q):
        cfg = self.cfg
        if channel not in self.lines:
            self.lines[channel] = {"i": np.zeros((2, cfg.line_len), dtype=np.int64),
                                   "q": np.zeros((2, cfg.line_len), dtype=np.int64),
                                   "known": np.zeros((2, cfg.line_len), dtype=bool)}
        line = self.lines[channel]
        place = (t % 2, (t >> 1) % cfg.line_len)
        line["i"][place] = quantize(cfg, mf_i)
        line["q"][place] = quantize(cfg, mf_q)
        line["known"][place] = True

    def window(self, channel, t):
        """Samples t - 126 .. t (n = 0 oldest), or None where never written."""
        cfg = self.cfg
        line = self.lines.get(channel)
        if line is None:
            return None
        p = t % 2
        u = (t >> 1) % cfg.line_len
        places = (u - (cfg.chips - 1) + np.arange(cfg.chips)) % cfg.line_len
        if not line["known"][p, places].all():
            return None
        return line["i"][p, places], line["q"][p, places]

    # ------------------------------------------------------------------------
    # One beat
    # ------------------------------------------------------------------------
    def step(self, tag, mf_i, mf_q):
        cfg = self.cfg
        channel = tag_get(cfg, tag, "MTK_TAG_CH")
        j = tag_get(cfg, tag, "MTK_TAG_SIDX")
        clr = tag_get(cfg, tag, "MTK_TAG_CLR")
        reacq = tag_get(cfg, tag, "MTK_TAG_REACQ")
        code = tag_get(cfg, tag, "MTK_DS_TAG_CODE")
        thresh = tag_get(cfg, tag, "MTK_DS_TAG_THRESH")
        half = 0 if j % 2 else 1
        t = ((j - 1) // 2 if half == 0 else (j - 2) // 2) % cfg.t_mod
        phase = t % cfg.phase_mod

        # row in, reset state on a clear
        if clr:
            row = Row(cfg)
        elif channel in self.rows:
            row = self.rows[channel].copy(cfg)
        else:
            raise ValueError(f"beat {self.beat}: channel {channel} used before its clear")

        if clr:
            self.hits["clear on odd index" if j % 2 else "clear on even index"] += 1
        if j < 2:
            self.hits["sample index wrap or restart"] += 1

        # line and fill count
        counts = self.count_at.setdefault(channel, {})
        if half == 1:
            written = (j // 2) % cfg.t_mod
            self.write_line(channel, written, mf_i, mf_q)
            row.fill = 1 if clr or reacq else min(row.fill + 1, cfg.fill_full)
            counts[written] = row.fill
            counts.pop((written - 4) % cfg.t_mod, None)
        elif clr or reacq:
            row.fill = 0

        # despread window and its two views
        samples = self.window(channel, t)
        known = samples is not None and counts.get(t) == cfg.fill_full
        bins, energy = (None, None)
        if samples is not None:
            bins, energy = half_hypothesis(cfg, self.tw, samples[0], samples[1],
                                           self.codes[code], half)
        complete = (row.fill == cfg.fill_full) if half == 0 else False

        detection = None
        even_open = row.half_open
        row.half_open = 0
        even_p, even_k = row.even_p, row.even_k
        row.even_p = row.even_k = 0
        even_parts = [c.even for c in row.cands]
        for cand in row.cands:
            cand.even = 0

        if half == 0:
            # floor, searching or not
            if complete:
                self.hits["floor load" if not row.floor_ok else "floor update"] += 1
                gain = (energy << (2 + cfg.floor_frac)) >> cfg.power_shift
                if row.floor_ok:
                    row.floor = row.floor + ((gain - row.floor) >> cfg.floor_leak)
                else:
                    row.floor = gain
                    row.floor_ok = 1
                assert 0 <= row.floor < (1 << cfg.floor_w)
            if reacq:
                self.hits["reacq on even half"] += 1
                self.empty(row)
            elif row.searching and complete and not clr:
                self.hits["even half evaluated"] += 1
                row.half_open = 1
                row.even_p, row.even_k = best_bin(bins)
                for cand in row.cands:
                    if cand.valid and cand.phase == phase:
                        cand.even = look_part(bins, cand.bin)
        else:
            if (clr and self.rows.get(channel) is not None and self.rows[channel].half_open) or \
                    (reacq and even_open):
                self.hits["clear or reacq between halves"] += 1
            if reacq:
                self.hits["reacq on odd half"] += 1
                self.empty(row)
            elif even_open and not clr:
                self.hits["odd half evaluated"] += 1
                detection = self.odd_half(row, bins, phase, thresh, even_p, even_k, even_parts)

        self.rows[channel] = row
        self.beat += 1
        result = {
            "channel": channel,
            "half": half,
            "known": known,
            "bins": bins if known else None,
            "energy": energy if known else None,
            "row": pack_row(cfg, row),
            "searching": row.searching,
            "det": detection,
        }
        return result

    def reset(self):
        """Unit reset: rows are lost, and line samples of beats in flight may be."""
        self.rows.clear()
        self.lines.clear()
        self.count_at.clear()
        self.hits["reset"] += 1

    def empty(self, row):
        row.cands = [Candidate() for _ in range(self.cfg.cands)]
        row.searching = 1

    # ------------------------------------------------------------------------
    # Odd half: looks, tests, detection, replacement
    # ------------------------------------------------------------------------
    def passes(self, cand, thresh, looks, floor):
        cfg = self.cfg
        return cand.sum << (cfg.floor_frac + cfg.thresh_frac) >= thresh * looks * floor

    def odd_half(self, row, bins, phase, thresh, even_p, even_k, even_parts):
        cfg = self.cfg
        passed = False
        passed_any = False
        first_passed = None
        for index, cand in enumerate(row.cands):
            if not (cand.valid and cand.phase == phase):
                continue
            look = max(even_parts[index], look_part(bins, cand.bin))
            cand.sum = min(cand.sum + look, cfg.sum_max)
            cand.looks += 1
            self.hits["look"] += 1
            if cand.looks == cfg.looks_m:
                if self.passes(cand, thresh, cfg.looks_m, row.floor):
                    self.hits["test passed"] += 1
                    passed = True
                    first_passed = index if not passed_any else first_passed
                    passed_any = True
                else:
                    self.hits["test failed, dropped"] += 1
                    row.cands[index] = Candidate()

        if passed:
            chosen = None
            for index, cand in enumerate(row.cands):
                eligible = cand.valid and cand.looks >= cfg.handoff_looks and \
                    self.passes(cand, thresh, cand.looks, row.floor)
                if not eligible:
                    continue
                if chosen is None or \
                        row.cands[chosen].sum * cand.looks < cand.sum * row.cands[chosen].looks:
                    chosen = index
            best = row.cands[chosen]
            if row.cands[first_passed].looks != cfg.looks_m or chosen != first_passed:
                self.hits["handoff of another candidate"] += 1
            row.searching = 0
            return {"phase": best.phase, "bin": best.bin, "sum": best.sum,
                    "looks": best.looks, "floor": row.floor}

        # replacement by the hypothesis's best bin
        odd_p, odd_k = best_bin(bins)
        if odd_p > even_p or (odd_p == even_p and odd_k < even_k):
            best_p, best_k = odd_p, odd_k
        else:
            best_p, best_k = even_p, even_k
        for cand in row.cands:
            near_phase = (cand.phase - phase) % cfg.phase_mod in (0, 1, cfg.phase_mod - 1)
            if cand.valid and near_phase and abs(cand.bin - best_k) <= 1:
                name = "entrant blocked" if cand.phase == phase else "entrant blocked, next phase"
                self.hits[name] += 1
                return None
        weakest = None
        for index, cand in enumerate(row.cands):
            if not cand.valid:
                weakest = index
                break
            if weakest is None or \
                    cand.sum * row.cands[weakest].looks < row.cands[weakest].sum * cand.looks:
                weakest = index
        target = row.cands[weakest]
        if odd_p == even_p:
            self.hits["best bin tie between halves"] += 1
        entrant_side = best_p * target.looks
        weakest_side = target.sum << cfg.entry_shift
        if max(entrant_side, weakest_side) >= 1 << ENTRY_COMPARE_W:
            raise OverflowError(f"entry comparison past {ENTRY_COMPARE_W} bits")
        stronger = entrant_side > weakest_side
        if target.valid and not stronger:
            self.hits["entrant too weak"] += 1
        if not target.valid or stronger:
            name = "entry replacing the weakest" if target.valid else "entry to a free place"
            self.hits[name] += 1
            entrant = Candidate()
            entrant.valid = 1
            entrant.phase = phase
            entrant.bin = best_k
            entrant.sum = best_p
            entrant.looks = 1
            row.cands[weakest] = entrant
        return None


def read_code_table(path):
    words = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#")[0].split("//")[0].strip()
            if line:
                words.append(int(line, 16))
    return words


# ============================================================================
# Self-check against a floating-point transform
# ============================================================================
def rounding_bound(cfg):
    """Worst error of the integer FFT, from the rounding of R() and of the
    twiddles, grown by four at each radix-4 sum."""
    half_lsb = math.sqrt(2.0) / 2.0
    twiddle_error = half_lsb / (1 << cfg.tw_frac)
    largest_a1 = math.sqrt(2.0) * (1 << (cfg.stage_w["A1"] - 1))
    largest_a2 = math.sqrt(2.0) * (1 << (cfg.stage_w["A2"] - 1))
    after_b1 = half_lsb + largest_a1 * twiddle_error
    after_b2 = 4.0 * after_b1 + half_lsb + largest_a2 * twiddle_error
    return 4.0 * after_b2


def self_check(trials=400, seed=1):
    cfg = Config()
    tw = Twiddles(cfg)
    rng = np.random.default_rng(seed)
    limit = (1 << (cfg.stage_w["a"] - 1)) - 1
    worst = 0.0
    for trial in range(trials):
        ar = rng.integers(-limit, limit + 1, 64)
        ai = rng.integers(-limit, limit + 1, 64)
        if trial % 8 == 0:
            ar = np.full(64, 2 * cfg.q_max * (1 if trial % 16 else -1))
        x_re, x_im = fft64(cfg, tw, ar, ai)
        error = np.abs(x_re + 1j * x_im - np.fft.fft(ar + 1j * ai)).max()
        worst = max(worst, float(error))
    bound = rounding_bound(cfg)
    print(f"integer FFT against float over {trials} windows: worst error {worst:.2f}, "
          f"bound {bound:.2f}")

    # bins of both halves against a zero-padded 128-point transform
    word = int(rng.integers(0, 1 << 62))
    x_i = rng.integers(-cfg.q_max, cfg.q_max + 1, 64)
    x_q = rng.integers(-cfg.q_max, cfg.q_max + 1, 64)
    padded = np.fft.fft(np.concatenate([2 * (x_i + 1j * x_q) * code_chips(cfg, word),
                                        np.zeros(64)]))
    misplaced = 0
    for half in (0, 1):
        bins, _ = half_hypothesis(cfg, tw, x_i, x_q, word, half)
        for k, p in bins:
            exact = abs(padded[k % 128]) ** 2 / (1 << cfg.power_shift)
            margin = 2 * bound / math.sqrt(1 << cfg.power_shift) + 1
            if abs(math.sqrt(p) - math.sqrt(exact)) > margin:
                misplaced += 1
    print(f"bins of both halves outside the bound: {misplaced}")
    return worst <= bound and misplaced == 0


if __name__ == "__main__":
    import sys
    sys.exit(0 if self_check() else 1)
