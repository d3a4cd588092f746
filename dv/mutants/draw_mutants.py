#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py : draw one-line RTL faults into the mutant table
# ============================================================================
"""Draws one-line faults from the RTL of each unit with shuf, half of them on
control lines, and appends them to mutants.tsv. Rows already in the table
stay; a later draw only adds rows. With --since, only lines added or changed
after that revision are drawn, in turn over the units that have them."""

import argparse
import os
import re
import subprocess

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")

# Unit, its RTL files, the test folder that must catch its faults
UNITS = [
    ("ctx_engine",   ["mtk_ctx_engine.v", "mtk_ctx_bank.v"],         "ctx_engine"),
    ("input_sched",  ["mtk_input_sched.v"],                          "input_sched"),
    ("agc",          ["mtk_agc.v"],                                  "agc"),
    ("derotator",    ["mtk_derotator.v"],                            "derotator"),
    ("decimator",    ["mtk_decimator.v"],                            "decimator"),
    ("filter_array", ["mtk_filter_array.v", "mtk_filter_line.v",
                      "mtk_filter_mac.v"],                           "filter_array"),
    ("fll_timing",   ["mtk_fll_timing.v", "mtk_timing_loop.v",
                      "mtk_farrow.v"],                               "fll_timing"),
    ("dd_pll",       ["mtk_dd_pll.v"],                               "dd_pll"),
    ("frame_sync",   ["mtk_frame_sync.v", "mtk_sync_search.v",
                      "mtk_crc16.v"],                                "frame_sync"),
    ("frame_out",    ["mtk_frame_out.v", "mtk_axis_reader.v",
                      "mtk_frame_queue.v"],                          "frame_out"),
    ("freq_est",     ["mtk_freq_est.v", "mtk_freq_cordic.v"],        "freq_est"),
    ("burst_det",    ["mtk_burst_det.v"],                            "burst_det"),
    ("regs",         ["mtk_regs.v", "mtk_regs_store.v"],             "regs"),
    ("ds_line_fft",  ["mtk_ds_line.v", "mtk_ds_fft.v",
                      "mtk_ds_fft_rotate.v", "mtk_ds_fft_butterfly.v",
                      "mtk_ds_fft_swap.v", "mtk_ds_fft_power.v"],      "ds_fft"),
    ("ds_cand",      ["mtk_ds_cand.v", "mtk_ds_cand_stream.v"],    "ds_cand"),
    ("ds_track",     ["mtk_ds_track.v", "mtk_ds_track_corr.v",
                      "mtk_ds_track_symbol.v", "mtk_ds_track_pull.v"], "ds_track"),
]

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq_to_ne",    r"==",                 "!="),
    ("ne_to_eq",    r"!=",                 "=="),
    ("and_to_or",   r"&&",                 "||"),
    ("or_to_and",   r"\|\|",               "&&"),
    ("plus_to_minus", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("minus_to_plus", r"(?<=[\w)\]]) - (?=[\w(])",  " + "),
    ("one_to_zero", r"1'b1",               "1'b0"),
    ("zero_to_one", r"1'b0",               "1'b1"),
    ("drop_not",    r"!(?=[\w(])",         ""),
    ("ge_to_gt",    r">=",                 ">"),
    ("gt_to_ge",    r"(?<![>=-])>(?![>=])", ">="),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|_en\b|_en_|pending|busy|"
                     r"clear|clr|strobe|last|full|empty|lock|phase|count)",
                     re.I)


def committed(name, revision):
    return subprocess.run(["git", "show", f"{revision}:rtl/{name}"],
                          cwd=ROOT, capture_output=True, text=True,
                          check=True).stdout


def changed_lines(name, since, revision):
    """Line numbers of rtl/name added or changed from since to revision."""
    path = "rtl/" + name
    known = subprocess.run(["git", "cat-file", "-e", f"{since}:{path}"],
                           cwd=ROOT, capture_output=True)
    if known.returncode != 0:
        return None
    diff = subprocess.run(["git", "diff", "-U0", since, revision, "--", path],
                          cwd=ROOT, capture_output=True, text=True,
                          check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, length = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + length))
    return numbers


def candidates(source, only=None):
    rows = []
    for number, text in enumerate(source.split("\n"), 1):
        if only is not None and number not in only:
            continue
        code = text.split("//", 1)[0]
        stripped = code.strip()
        if (not stripped or stripped.startswith(("`", "localparam",
                                                  "parameter", "input",
                                                  "output", "wire [",
                                                  "reg [", "/*", "*"))
                or "assert" in code or "$" in code
                or re.search(r"\bfor\s*\(|\bgenvar\b", code)):
            continue
        usable = [op for op in OPERATORS if re.search(op[1], code)]
        if usable:
            kind = "control" if CONTROL.search(code) else "data"
            rows.append((number, text, kind, usable))
    return rows


def shuf(items, count, seed_name):
    if not items:
        return []
    source = os.path.join(ROOT, "build", "mutants", "random_" + seed_name)
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((seed_name * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), "--random-source",
                             source], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split("\n")[:count]


def make_row(item, kind, seed_name):
    unit, name, number, text, usable, tests = item
    choice = shuf([str(i) for i in range(len(usable))], 1,
                  seed_name + f"_{name}_{number}")[0]
    op_name, pattern, replacement = usable[int(choice)]
    new = re.sub(pattern, replacement, text, count=1)
    return [unit, kind, name, str(number), op_name, text.strip(), new.strip(),
            tests]


def spread(pool, count, seed_name):
    """Units in shuf order, one line each in turn, kinds alternating."""
    units = sorted({item[0] for kind in pool for item in pool[kind]})
    order = shuf(units, len(units), seed_name + "_units")
    queues = {}
    for unit in order:
        for kind in ("control", "data"):
            keys = [str(i) for i, item in enumerate(pool[kind])
                    if item[0] == unit]
            queues[unit, kind] = [pool[kind][int(key)] for key in
                                  shuf(keys, len(keys),
                                       seed_name + f"_{unit}_{kind}")]
    rows = []
    made = {"control": 0, "data": 0}
    slot = 0
    while len(rows) < count and any(queues.values()):
        unit = order[slot % len(order)]
        slot += 1
        # The kind behind goes first, and a unit without it gives the other
        kind = min(("control", "data"), key=lambda name: made[name])
        if not queues[unit, kind]:
            kind = "data" if kind == "control" else "control"
        if queues[unit, kind]:
            made[kind] += 1
            rows.append(make_row(queues[unit, kind].pop(0), kind, seed_name))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed-name", default="mintaka_first_draw")
    parser.add_argument("--since", default="")
    # Committed RTL only, never the edits of a working copy
    parser.add_argument("--revision", default="HEAD")
    args = parser.parse_args()

    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle
                        if line.strip() and not line.startswith("#")]
    # Line numbers of old rows drift, so their text marks them as taken
    taken = {(row[3], " ".join(row[6].split())) for row in existing}

    pool = {"control": [], "data": []}
    for unit, files, tests in UNITS:
        for name in files:
            only = changed_lines(name, args.since, args.revision) \
                if args.since else None
            for number, text, kind, usable in candidates(
                    committed(name, args.revision), only):
                if (name, " ".join(text.split())) not in taken:
                    pool[kind].append((unit, name, number, text, usable,
                                       tests))

    rows = []
    if args.since:
        rows = spread(pool, args.count, args.seed_name)
    else:
        for kind in ("control", "data"):
            keys = [str(i) for i in range(len(pool[kind]))]
            for key in shuf(keys, args.count // 2,
                            args.seed_name + "_" + kind):
                rows.append(make_row(pool[kind][int(key)], kind,
                                     args.seed_name))

    start = max([int(row[0][1:]) for row in existing] + [0]) + 1
    write_header = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if write_header:
            handle.write("# Deliberate test bugs: one-line faults applied to a copy of the RTL.\n"
                         "# id\tunit\tkind\tfile\tline\toperator\told text\tnew text\ttests\n")
        for offset, row in enumerate(rows):
            handle.write("\t".join([f"M{start + offset:02d}"] + row) + "\n")
    print(f"{len(rows)} rows added to {os.path.relpath(TABLE, ROOT)}")


if __name__ == "__main__":
    main()
