#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py : draw one-line RTL faults into the mutant table
# ============================================================================
"""Draws one-line faults from the RTL of each unit with shuf, half of them on
control lines, and appends them to mutants.tsv. Rows already in the table
stay; a later draw only adds rows."""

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


def candidates(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.rstrip("\n")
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed-name", default="mintaka_first_draw")
    args = parser.parse_args()

    pool = {"control": [], "data": []}
    for unit, files, tests in UNITS:
        for name in files:
            for number, text, kind, usable in candidates(
                    os.path.join(ROOT, "rtl", name)):
                pool[kind].append((unit, name, number, text, usable, tests))

    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle
                        if line.strip() and not line.startswith("#")]
    taken = {(row[3], row[4]) for row in existing}

    rows = []
    for kind in ("control", "data"):
        keys = [f"{i}" for i, item in enumerate(pool[kind])
                if (item[1], str(item[2])) not in taken]
        for key in shuf(keys, args.count // 2, args.seed_name + "_" + kind):
            unit, name, number, text, usable, tests = pool[kind][int(key)]
            choice = shuf([str(i) for i in range(len(usable))], 1,
                          args.seed_name + f"_{name}_{number}")[0]
            op_name, pattern, replacement = usable[int(choice)]
            new = re.sub(pattern, replacement, text, count=1)
            rows.append([unit, kind, name, str(number), op_name,
                         text.strip(), new.strip(), tests])

    start = len(existing) + 1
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
