#!/usr/bin/env python3
# ============================================================================
# run_coverage.py : line and branch coverage of the RTL
# ============================================================================
"""Builds the testbenches with Verilator coverage, runs the chosen tests,
merges their coverage data and prints line and branch coverage of rtl/*.v.
Exits 0 when every build and run completed and the figures were computed,
1 otherwise. The 90 % target is reported as MET or MISSED."""

import argparse
import concurrent.futures
import fnmatch
import glob
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(
    os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "coverage")
BUILD = os.path.join(ROOT, "build", "coverage")
TARGET = 90.0

# ----------------------------------------------------------------------------
# Test set
# ----------------------------------------------------------------------------
# Every unit test and every top-level test without a result check runs,
# including the register and counter tests on a generated stream. Of the
# top-level tests checked against the model, only these run. The last two
# bring the 4.8 and 2.4 kbaud frames and the channels above 63.
TOP_STIMULUS = [
    "smoke",
    "smoke_backpressure",
    "crc_error",
    "bad_length",
    "clear_midframe",
    "rate_change",
    "inverted",
    "reset_midtraffic_bp",
    "impulse_preamble",
    "slip_ramp",
    "header_clip",
    "header_inverted",
    "clean_all128",
]

# Mintaka-DS top level: every register test, and these of the tests
# checked against the model
DS_TOP_STIMULUS = [
    "multi_8",
    "acq_corners",
    "burst_after_abandon",
    "impulse_preamble",
    "narrowband",
    "mid_burst_writes",
    "overrun_backpressure",
    "page_overrun",
    "reset_midtraffic",
    "noise_short",
]

# Tests left out of the set, each with its reason
LEFT_OUT = {
    "ctx_engine/clear_at_commit_8ch":
        "Verilator's random sequence at seed 52 misses one of the commit-cycle "
        "cases that the test requires, so it stops with an error. It passes "
        "in the simulator.",
}

# ----------------------------------------------------------------------------
# Units of the report
# ----------------------------------------------------------------------------
UNITS = [
    ("Input scheduler",          ["mtk_input_sched.v"]),
    ("Context engine",           ["mtk_ctx_engine.v", "mtk_ctx_bank.v",
                                  "mtk_sram_1p.v", "mtk_sram_2p.v"]),
    ("AGC",                      ["mtk_agc.v"]),
    ("Burst detector",           ["mtk_burst_det.v"]),
    ("Derotator and decimator",  ["mtk_derotator.v", "mtk_decimator.v",
                                  "mtk_sine_table.v", "mtk_mult.v"]),
    ("Filter array",             ["mtk_filter_array.v", "mtk_filter_line.v",
                                  "mtk_filter_mac.v", "mtk_filter_clip.v",
                                  "mtk_filter_coeffs.v"]),
    ("Carrier estimator",        ["mtk_freq_est.v", "mtk_freq_cordic.v"]),
    ("FLL and timing recovery",  ["mtk_fll_timing.v", "mtk_timing_loop.v",
                                  "mtk_farrow.v", "mtk_timing_sincos.v"]),
    ("Decision-feedback PLL",    ["mtk_dd_pll.v", "mtk_pll_log_table.v",
                                  "mtk_pll_recip_table.v"]),
    ("Frame synchronizer",       ["mtk_frame_sync.v", "mtk_sync_search.v",
                                  "mtk_crc16.v"]),
    ("Frame output",             ["mtk_frame_out.v", "mtk_frame_queue.v",
                                  "mtk_axis_reader.v"]),
    ("Registers",                ["mtk_regs.v", "mtk_regs_store.v"]),
    ("Top level",                ["mtk_rx_top.v"]),
    ("DS search line",           ["mtk_ds_line.v"]),
    ("DS FFT",                   ["mtk_ds_fft.v", "mtk_ds_fft_rotate.v",
                                  "mtk_ds_fft_butterfly.v",
                                  "mtk_ds_fft_swap.v", "mtk_ds_fft_power.v",
                                  "mtk_ds_twiddles.v"]),
    ("DS candidates",            ["mtk_ds_cand.v", "mtk_ds_cand_stream.v"]),
    ("DS code search",           ["mtk_ds_search.v"]),
    ("DS tracking unit",         ["mtk_ds_track.v", "mtk_ds_track_corr.v",
                                  "mtk_ds_track_symbol.v",
                                  "mtk_ds_track_pull.v"]),
    ("DS top level",             ["mtk_ds_top.v"]),
]

# Units of the Mintaka-DS subtotal. The reused modules count in the
# Mintaka-RX units.
DS_UNITS = {unit for unit, _ in UNITS if unit.startswith("DS ")}

TOP_GROUPS = ("top", "top_ds")

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    # Only the tb_top sources and a few unit testbenches carry a timescale.
    # The others take the same one instead of a mixed-timescale error.
    "--timescale", "1ns/1ps",
    "-Irtl", "-Idv/tb",
    # The top-level model takes over ten minutes to compile at the default
    # -Os and about a minute at -O1, with the same simulation speed.
    "-MAKEFLAGS", "OPT_FAST=-O1",
    os.path.join("dv", "coverage", "coverage_waivers.vlt"),
]

# A test is stopped after 900 s of processor time. The wall-clock limit
# only catches a test that stops running, because on a machine shared with
# other jobs a long test can take several times its processor time.
RUN_CPU_LIMIT = 900
RUN_TIMEOUT = 3600


def read_list(path, group):
    tests = []
    folder = os.path.dirname(path)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = shlex.split(line)
            if len(words) < 3 or not words[2].isdigit():
                raise SystemExit(f"{path}:{number}: unparsed line: {line}")
            test = {"name": f"{group}/{words[0]}", "top": words[1],
                    "seed": words[2], "filelist": os.path.join(folder, "tb.f"),
                    "group": group, "gen": None, "post": None,
                    "plusargs": [], "params": [], "compare": False}
            for word in words[3:]:
                if word.startswith("compare="):
                    test["compare"] = True
                elif word.startswith("gen="):
                    test["gen"] = word[4:]
                elif word.startswith("post="):
                    test["post"] = word[5:]
                elif word.startswith("+"):
                    test["plusargs"].append(word)
                elif word.startswith("-G"):
                    test["params"].append(word)
                else:
                    raise SystemExit(f"{path}:{number}: unknown word {word}")
            tests.append(test)
    return tests


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def select_tests():
    tests = []
    for test in read_list(os.path.join(ROOT, "dv", "top", "tests.list"),
                          "top"):
        short = test["name"].split("/", 1)[1]
        if test["compare"]:
            continue
        if test["post"] is None or short in TOP_STIMULUS:
            tests.append(test)
    path = os.path.join(ROOT, "dv", "top_ds", "tests.list")
    if os.path.exists(path):
        for test in read_list(path, "top_ds"):
            short = test["name"].split("/", 1)[1]
            if test["compare"]:
                continue
            if test["post"] is None or short in DS_TOP_STIMULUS:
                tests.append(test)
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*",
                                              "tests.list"))):
        group = os.path.basename(os.path.dirname(path))
        tests += read_list(path, group)
    return tests


# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
def build_key(test):
    text = " ".join([test["filelist"], test["top"]] + sorted(test["params"]))
    digest = hashlib.sha1(text.encode()).hexdigest()[:8]
    return f"{test['group']}_{test['top']}_{digest}"


def build(key, test, jobs):
    folder = os.path.join(BUILD, "obj", key)
    os.makedirs(folder, exist_ok=True)
    command = ["verilator"] + VERILATOR_FLAGS + [
        "-f", os.path.relpath(test["filelist"], ROOT),
        "--top-module", test["top"], "-j", str(jobs),
        "--Mdir", folder, "-o", "sim"] + test["params"]
    log = os.path.join(BUILD, "obj", key + ".log")
    start = time.time()
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(word) for word in command) + "\n")
        handle.flush()
        result = subprocess.run(command, cwd=ROOT, stdout=handle,
                                stderr=subprocess.STDOUT)
    ok = result.returncode == 0 and os.path.exists(os.path.join(folder,
                                                                "sim"))
    reason = ""
    if not ok:
        with open(log, errors="replace") as handle:
            errors = [line.strip() for line in handle
                      if line.startswith("%Error")]
        reason = errors[0][:200] if errors else f"exit {result.returncode}"
    return key, ok, reason, time.time() - start


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
def run(test, key):
    folder = os.path.join(BUILD, "run", test["name"].replace("/", "_"))
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    data = os.path.join(folder, "coverage.dat")
    start = time.time()
    if test["gen"]:
        script, _, scenario = test["gen"].rpartition(":")
        command = [sys.executable, script or "dv/model/gen_stimulus.py",
                   "--scenario", scenario, "--seed", test["seed"], "--out",
                   folder]
        result = subprocess.run(command, cwd=ROOT, capture_output=True,
                                text=True)
        if result.returncode != 0:
            tail = (result.stderr.strip().splitlines() or ["?"])[-1]
            return test, False, "stimulus generation failed: " + tail, 0.0
    command = ["sh", "-c", f"ulimit -S -t {RUN_CPU_LIMIT}; exec \"$@\"",
               "sim", os.path.join(BUILD, "obj", key, "sim"),
               f"+verilator+seed+{test['seed']}", f"+seed={test['seed']}",
               f"+verilator+coverage+file+{data}",
               f"+stim_dir={folder}"] + test["plusargs"]
    log = os.path.join(folder, "sim.log")
    try:
        with open(log, "w") as handle:
            result = subprocess.run(command, cwd=ROOT, stdout=handle,
                                    stderr=subprocess.STDOUT,
                                    timeout=RUN_TIMEOUT)
    except subprocess.TimeoutExpired:
        return test, False, f"time-out after {RUN_TIMEOUT} s", \
            time.time() - start
    if result.returncode == -signal.SIGXCPU:
        return test, False, f"time-out after {RUN_CPU_LIMIT} s of " \
            f"processor time", time.time() - start
    with open(log, errors="replace") as handle:
        text = handle.read()
    if result.returncode != 0 or "TEST PASSED" not in text:
        lines = [line for line in text.splitlines()
                 if re.search(r"error|fatal|fail", line, re.I)]
        reason = lines[0] if lines else \
            f"exit {result.returncode}, no TEST PASSED"
        return test, False, reason[:200], time.time() - start
    if not os.path.exists(data):
        return test, False, "no coverage data written", time.time() - start
    if test["post"]:
        name = "check_results" if test["post"] == "check" else test["post"]
        script = name if name.endswith(".py") else \
            os.path.join("dv", "model", name + ".py")
        if not os.path.exists(os.path.join(ROOT, script)):
            return test, False, f"post-check {script} missing", \
                time.time() - start
        result = subprocess.run([sys.executable, script, folder], cwd=ROOT,
                                capture_output=True, text=True)
        with open(os.path.join(folder, "check.log"), "w") as handle:
            handle.write(result.stdout + result.stderr)
        if result.returncode != 0:
            tail = (result.stdout.strip().splitlines() or ["?"])[-1]
            return test, False, "check: " + tail, time.time() - start
    return test, True, "", time.time() - start


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------
def read_points(path):
    """Yields (fields, count) for every point of a coverage data file."""
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line[3:].rstrip("\n").rpartition("' ")
            fields = {}
            for item in key.split("\x01"):
                if "\x02" in item:
                    name, _, value = item.partition("\x02")
                    fields[name] = value
            yield fields, int(count)


def span_lines(fields):
    text = fields.get("S")
    if not text:
        return [int(fields["l"])]
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def read_exclusions(path):
    """FILE TARGET [arm=then|else] REASON, one a line, where TARGET is LINE,
    FIRST-LAST, /REGEX/ or /REGEX/../REGEX/."""
    rules = []
    if not os.path.exists(path):
        return rules
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r"(\S+)\s+(/.*?/\.\./.*?/|/.*?/|\d+(?:-\d+)?)"
                             r"(?:\s+arm=(then|else))?\s+(.*)$", line)
            if not match or not match.group(4).strip():
                raise ValueError(f"{path}:{number}: needs file, line or "
                                 f"pattern, and a reason")
            target = match.group(2)
            if "/../" in target:
                first, _, last = target[1:-1].partition("/../")
                rule = ("span", re.compile(first), re.compile(last))
            elif target.startswith("/"):
                rule = ("pattern", re.compile(target[1:-1]))
            else:
                first, _, last = target.partition("-")
                rule = ("lines", int(first), int(last or first))
            rules.append({"file": match.group(1), "rule": rule,
                          "arm": match.group(3), "target": target,
                          "reason": match.group(4).strip(), "hits": 0,
                          "reached": 0, "spans": {}})
    return rules


ARMS = {"then": ("if", "cond_then"), "else": ("else", "cond_else")}


def span_of(rule, path, sources):
    """Lines from each match of the first pattern to the next of the last."""
    if path not in rule["spans"]:
        numbers = set()
        inside = False
        for index, text in enumerate(sources[path], 1):
            if not inside and rule["rule"][1].search(text):
                inside = True
            if inside:
                numbers.add(index)
                if rule["rule"][2].search(text) and \
                        not rule["rule"][1].search(text):
                    inside = False
        rule["spans"][path] = numbers
    return rule["spans"][path]


def excluded(rules, path, line, sources, kind, arm, count):
    for rule in rules:
        if not fnmatch.fnmatch(path, rule["file"]):
            continue
        if rule["arm"] and (kind != "branch" or
                            arm not in ARMS[rule["arm"]]):
            continue
        target = rule["rule"]
        if target[0] == "lines":
            hit = target[1] <= line <= target[2]
        elif target[0] == "span":
            hit = line in span_of(rule, path, sources)
        else:
            text = sources[path][line - 1] if line <= len(sources[path]) \
                else ""
            hit = bool(target[1].search(text))
        if hit:
            rule["hits"] += 1
            if count:
                rule["reached"] += 1
            return True
    return False


def measure(data, rules):
    """Line and branch figures per RTL file from merged coverage data."""
    rtl = sorted(os.path.relpath(path, ROOT)
                 for path in glob.glob(os.path.join(ROOT, "rtl", "*.v")))
    sources = {}
    for path in rtl:
        with open(os.path.join(ROOT, path), errors="replace") as handle:
            sources[path] = handle.read().splitlines()
    lines = {}
    branches = {}
    covers = {}
    for fields, count in read_points(data):
        kind = fields.get("t", "")
        path = fields.get("f", "")
        if os.path.isabs(path):
            path = os.path.relpath(path, ROOT)
        if kind == "user":
            # One point per checker instance, summed over the builds
            scope = fields.get("h", "").split(".")
            ident = (path, fields.get("l"), fields.get("o"),
                     scope[-2] if len(scope) > 1 else "")
            covers[ident] = covers.get(ident, 0) + count
            continue
        if path not in sources:
            continue
        line = int(fields["l"])
        if kind == "line":
            for number in span_lines(fields):
                if excluded(rules, path, number, sources, kind,
                            fields.get("o"), count):
                    continue
                ident = (path, number)
                point = (fields.get("n"), fields.get("o"), fields["l"])
                lines.setdefault(ident, {})
                lines[ident][point] = lines[ident].get(point, 0) + count
        elif kind == "branch":
            if excluded(rules, path, line, sources, kind, fields.get("o"),
                        count):
                continue
            ident = (path, line, fields.get("n"), fields.get("o"))
            branches[ident] = branches.get(ident, 0) + count
    figures = {path: [0, 0, 0, 0, []] for path in rtl}
    for (path, number), points in lines.items():
        figures[path][1] += 1
        if all(value > 0 for value in points.values()):
            figures[path][0] += 1
        else:
            figures[path][4].append(number)
    for (path, number, _column, _name), count in branches.items():
        figures[path][3] += 1
        if count > 0:
            figures[path][2] += 1
        else:
            figures[path][4].append(number)
    missed = sorted(f"{ident[0]}:{ident[1]} {ident[3]}.{ident[2]}"
                    for ident, count in covers.items() if count == 0)
    return figures, (len(covers) - len(missed), len(covers), missed)


# ----------------------------------------------------------------------------
# Frame cover points
# ----------------------------------------------------------------------------
# Taken from the frames the scoreboard received, because the Verilator
# covergroup counts no 9.6 kbaud frame in runs made mostly of them.
FRAME_BINS = (
    [("length", name) for name in ("0", "1", "2", "3", "4-63", "64")] +
    [("length mod 4", str(tail)) for tail in range(4)] +
    [("rate", name) for name in ("9.6k", "4.8k", "2.4k")] +
    [("rate x inverted", f"{name}/{polarity}")
     for name in ("9.6k", "4.8k", "2.4k") for polarity in (0, 1)] +
    [("crc_err", "0"), ("crc_err", "1"), ("clip", "0"), ("clip", "1")] +
    [("channel", name) for name in ("0", "1-63", "64-126", "127")])

RATE_NAMES = {0: "9.6k", 1: "4.8k", 2: "2.4k"}


def frame_bins(channel, length, crc_err, inverted, clip, rate):
    hits = [("length", str(length) if length < 4 else
             "64" if length == 64 else "4-63"),
            ("length mod 4", str(length % 4)),
            ("crc_err", str(crc_err)), ("clip", str(clip)),
            ("channel", "0" if channel == 0 else "127" if channel == 127
             else "1-63" if channel < 64 else "64-126")]
    if rate in RATE_NAMES:
        hits += [("rate", RATE_NAMES[rate]),
                 ("rate x inverted", f"{RATE_NAMES[rate]}/{inverted}")]
    return hits


def read_frames(folders):
    """Counts per frame bin over the received.txt files of the folders."""
    counts = {point: 0 for point in FRAME_BINS}
    frames = 0
    for folder in folders:
        path = os.path.join(folder, "received.txt")
        if not os.path.exists(path):
            continue
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                words = line.split()
                if not words or words[0] == "COUNTER":
                    continue
                if len(words) < 6 or not all(word.lstrip("-").isdigit()
                                             for word in words[:6]):
                    raise ValueError(f"{path}:{number}: unparsed frame line")
                values = [int(word) for word in words[:6]]
                frames += 1
                for point in frame_bins(*values):
                    if point in counts:
                        counts[point] += 1
    return frames, counts


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    numbers = sorted(set(numbers))
    parts = []
    for number in numbers:
        if parts and number == parts[-1][1] + 1:
            parts[-1][1] = number
        else:
            parts.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in parts)


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    global BUILD
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", default="",
                        help="regex on test names, for trials only")
    parser.add_argument("--jobs", type=int,
                        default=len(os.sched_getaffinity(0)))
    parser.add_argument("--build", default=BUILD,
                        help="folder of builds, runs and reports")
    args = parser.parse_args()
    BUILD = os.path.abspath(args.build)

    started = time.time()
    failures = []
    tests = [test for test in select_tests()
             if re.search(args.only, test["name"])]
    for group, chosen in (("top", TOP_STIMULUS),
                          ("top_ds", DS_TOP_STIMULUS)):
        path = os.path.join(ROOT, "dv", group, "tests.list")
        if not os.path.exists(path):
            continue
        others = [test["name"] for test in read_list(path, group)
                  if test["post"] and
                  test["name"].split("/", 1)[1] not in chosen]
        print(f"{group} tests with a result check outside the set, for run "
              f"time: {len(others)}")
    for name, reason in sorted(LEFT_OUT.items()):
        print(f"LEFT OUT {name:38s} {reason}")
    tests = [test for test in tests if test["name"] not in LEFT_OUT]
    if not tests:
        print("no test selected")
        print("coverage: line ? %, branch ? % (target 90 %)")
        return 1

    builds = {}
    for test in tests:
        builds.setdefault(build_key(test), test)
    print(f"{len(tests)} tests on {len(builds)} builds, {args.jobs} jobs",
          flush=True)
    os.makedirs(os.path.join(BUILD, "obj"), exist_ok=True)

    # Builds two at a time per pair of cores, each test starting as soon as
    # its build is ready
    build_pool = concurrent.futures.ThreadPoolExecutor(max(1, args.jobs // 2))
    run_pool = concurrent.futures.ThreadPoolExecutor(args.jobs)
    order = sorted(builds,
                   key=lambda key: builds[key]["group"] not in TOP_GROUPS)
    pending = [build_pool.submit(build, key, builds[key],
                                 4 if builds[key]["group"] in TOP_GROUPS
                                 else 2)
               for key in order]
    runs = []
    for job in concurrent.futures.as_completed(pending):
        key, ok, reason, seconds = job.result()
        print(f"{'BUILT' if ok else 'FAILED'} {key:38s} {seconds:7.1f} s"
              f"  {reason}", flush=True)
        if not ok:
            failures.append(f"build {key}: {reason}")
            continue
        runs += [run_pool.submit(run, test, key) for test in tests
                 if build_key(test) == key]
    # A failing test of the known-issues list is reported but does not fail
    # the run, as in make test. Its coverage is lost either way.
    known = read_known(os.path.join(ROOT, "dv", "known_issues.txt"))
    data_files = []
    top_folders = []
    for job in concurrent.futures.as_completed(runs):
        test, ok, reason, seconds = job.result()
        status = "PASS" if ok else "KNOWN" if test["name"] in known else \
            "FAIL"
        print(f"{status:6s} {test['name']:38s} {seconds:7.1f} s  {reason}",
              flush=True)
        if ok:
            folder = os.path.join(BUILD, "run",
                                  test["name"].replace("/", "_"))
            data_files.append(os.path.join(folder, "coverage.dat"))
            if test["group"] == "top":
                top_folders.append(folder)
        elif status == "FAIL":
            failures.append(f"run {test['name']}: {reason}")
    build_pool.shutdown()
    run_pool.shutdown()

    # Merge and annotate
    merged = os.path.join(BUILD, "merged.dat")
    figures = None
    if data_files:
        result = subprocess.run(["verilator_coverage", "--write", merged] +
                                sorted(data_files), cwd=ROOT,
                                capture_output=True, text=True)
        if result.returncode != 0:
            failures.append("merge: " + result.stderr.strip()[:200])
        else:
            annotate = os.path.join(BUILD, "annotate")
            result = subprocess.run(["verilator_coverage", "--annotate",
                                     annotate, merged], cwd=ROOT,
                                    capture_output=True, text=True)
            if result.returncode != 0:
                failures.append("annotate: " + result.stderr.strip()[:200])
            try:
                rules = read_exclusions(os.path.join(HERE, "exclusions.txt"))
                figures, covers = measure(merged, rules)
            except (OSError, ValueError) as error:
                failures.append(f"figures: {error}")
                figures = None

    line_text = branch_text = "?"
    if figures:
        print()
        print(f"{'file':28s} {'lines':>15s} {'branches':>15s}")
        totals = [0, 0, 0, 0]
        report = []
        for path, (lhit, ltot, bhit, btot, missed) in sorted(figures.items()):
            if ltot == 0 and btot == 0:
                print(f"{path:28s} {'no points':>15s}")
                continue
            print(f"{path:28s} {lhit:5d}/{ltot:<5d}{percent(lhit, ltot):4.0f}%"
                  f" {bhit:5d}/{btot:<5d}{percent(bhit, btot):4.0f}%")
            totals = [a + b for a, b in zip(totals, (lhit, ltot, bhit, btot))]
            if missed:
                report.append(f"{path}: {ranges(missed)}")
        line_pct = percent(totals[0], totals[1])
        branch_pct = percent(totals[2], totals[3])
        print(f"{'total':28s} {totals[0]:5d}/{totals[1]:<5d}{line_pct:4.0f}%"
              f" {totals[2]:5d}/{totals[3]:<5d}{branch_pct:4.0f}%")

        # Per unit
        print()
        print(f"{'unit':28s} {'lines':>17s} {'branches':>17s}")
        placed = set()
        subtotals = {"Mintaka-RX units": [0, 0, 0, 0],
                     "Mintaka-DS units": [0, 0, 0, 0]}
        for unit, names in UNITS:
            sums = [0, 0, 0, 0]
            for name in names:
                path = os.path.join("rtl", name)
                placed.add(path)
                if path not in figures:
                    failures.append(f"unit {unit}: {path} not found")
                    continue
                sums = [a + b for a, b in zip(sums, figures[path][:4])]
            lines_text = f"{sums[0]:5d}/{sums[1]:<5d}" \
                f"{percent(sums[0], sums[1]):6.1f}%" if sums[1] else \
                f"{'none':>17s}"
            branches_text = f"{sums[2]:5d}/{sums[3]:<5d}" \
                f"{percent(sums[2], sums[3]):6.1f}%" if sums[3] else \
                f"{'none':>17s}"
            print(f"{unit:28s} {lines_text} {branches_text}")
            group = "Mintaka-DS units" if unit in DS_UNITS else \
                "Mintaka-RX units"
            subtotals[group] = [a + b for a, b in zip(subtotals[group], sums)]
        for group, sums in subtotals.items():
            print(f"{group:28s} {sums[0]:5d}/{sums[1]:<5d}"
                  f"{percent(sums[0], sums[1]):6.1f}% {sums[2]:5d}/"
                  f"{sums[3]:<5d}{percent(sums[2], sums[3]):6.1f}%")
        print(f"{'total':28s} {totals[0]:5d}/{totals[1]:<5d}{line_pct:6.1f}%"
              f" {totals[2]:5d}/{totals[3]:<5d}{branch_pct:6.1f}%")
        for path in sorted(set(figures) - placed):
            failures.append(f"{path} belongs to no unit of the report")
        with open(os.path.join(BUILD, "uncovered.txt"), "w") as handle:
            handle.write("\n".join(report + ["", "cover properties not hit:"]
                                    + covers[2]) + "\n")
        for rule in rules:
            arm = f" arm={rule['arm']}" if rule["arm"] else ""
            print(f"excluded {rule['file']} {rule['target']}{arm}: "
                  f"{rule['hits']} points, {rule['reason']}")
            if rule["hits"] == 0:
                failures.append(f"exclusion {rule['file']} "
                                f"{rule['target']} matches no point")
            if rule["reached"]:
                failures.append(f"exclusion {rule['file']} "
                                f"{rule['target']}: {rule['reached']} of its "
                                f"points were reached")
        print(f"cover properties of the checkers hit: {covers[0]} of "
              f"{covers[1]}")
        try:
            frames, counts = read_frames(top_folders)
        except (OSError, ValueError) as error:
            failures.append(f"frame bins: {error}")
            frames, counts = 0, {}
        if not frames:
            failures.append("frame bins: no frame received by a passed "
                            "top-level test")
        if counts:
            hit = sum(1 for count in counts.values() if count)
            print(f"frame bins hit: {hit} of {len(counts)}, over {frames} "
                  f"frames of {len(top_folders)} top-level tests")
            for (point, name), count in counts.items():
                if count == 0:
                    print(f"frame bin not hit: {point} {name}")
            with open(os.path.join(BUILD, "uncovered.txt"), "a") as handle:
                handle.write("\nframe bins not hit:\n" + "".join(
                    f"{point} {name}\n" for (point, name), count
                    in counts.items() if count == 0))
        print(f"uncovered lines: {os.path.relpath(BUILD, ROOT)}/uncovered.txt"
              f", annotated sources: {os.path.relpath(BUILD, ROOT)}/annotate")
        line_text = f"{line_pct:.1f}"
        branch_text = f"{branch_pct:.1f}"
        met = line_pct >= TARGET and branch_pct >= TARGET
        print(f"target {TARGET:.0f} % of lines and branches: "
              f"{'MET' if met else 'MISSED'}")
    elif not failures:
        failures.append("no coverage data")

    times = os.times()
    print(f"run time {time.time() - started:.0f} s, processor time "
          f"{times.children_user + times.children_system:.0f} s")
    for failure in failures:
        print(f"ERROR {failure}")
    print(f"coverage: line {line_text} %, branch {branch_text} % "
          f"(target 90 %)")
    return 1 if failures or not figures else 0


if __name__ == "__main__":
    sys.exit(main())
