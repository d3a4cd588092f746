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
# Top-level tests with a stimulus folder. The directed tests (no gen= word)
# run in full, and every unit list runs in full.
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
]

# Tests left out of the set, each with its reason
LEFT_OUT = {
}

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    # Only the tb_top sources and a few unit testbenches carry a timescale.
    # The others take the same one instead of a mixed-timescale error.
    "--timescale", "1ns/1ps",
    "-Irtl", "-Idv/tb",
    os.path.join("dv", "coverage", "coverage_waivers.vlt"),
]

RUN_TIMEOUT = 900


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
        if test["gen"] is None or short in TOP_STIMULUS:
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
    os.makedirs(folder, exist_ok=True)
    data = os.path.join(folder, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)
    start = time.time()
    if test["gen"]:
        command = [sys.executable, "dv/model/gen_stimulus.py", "--scenario",
                   test["gen"], "--seed", test["seed"], "--out", folder]
        result = subprocess.run(command, cwd=ROOT, capture_output=True,
                                text=True)
        if result.returncode != 0:
            tail = (result.stderr.strip().splitlines() or ["?"])[-1]
            return test, False, "stimulus generation failed: " + tail, 0.0
    command = [os.path.join(BUILD, "obj", key, "sim"),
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
        result = subprocess.run([sys.executable, "dv/model/check_results.py",
                                 folder], cwd=ROOT, capture_output=True,
                                text=True)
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
    """FILE LINE[-LINE] REASON or FILE /REGEX/ REASON, one a line."""
    rules = []
    if not os.path.exists(path):
        return rules
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r"(\S+)\s+(/.*?/|\d+(?:-\d+)?)\s+(.*)$", line)
            if not match or not match.group(3).strip():
                raise ValueError(f"{path}:{number}: needs file, line or "
                                 f"pattern, and a reason")
            target = match.group(2)
            if target.startswith("/"):
                rule = ("pattern", re.compile(target[1:-1]))
            else:
                first, _, last = target.partition("-")
                rule = ("lines", int(first), int(last or first))
            rules.append({"file": match.group(1), "rule": rule,
                          "reason": match.group(3).strip(), "hits": 0})
    return rules


def excluded(rules, path, line, sources):
    for rule in rules:
        if not fnmatch.fnmatch(path, rule["file"]):
            continue
        kind = rule["rule"]
        if kind[0] == "lines":
            hit = kind[1] <= line <= kind[2]
        else:
            text = sources[path][line - 1] if line <= len(sources[path]) \
                else ""
            hit = bool(kind[1].search(text))
        if hit:
            rule["hits"] += 1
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
            ident = (path, fields.get("l"), fields.get("n"), fields.get("o"),
                     fields.get("page"))
            covers[ident] = covers.get(ident, 0) + count
            continue
        if path not in sources:
            continue
        line = int(fields["l"])
        if kind == "line":
            for number in span_lines(fields):
                if excluded(rules, path, number, sources):
                    continue
                ident = (path, number)
                point = (fields.get("n"), fields.get("o"), fields["l"])
                lines.setdefault(ident, {})
                lines[ident][point] = lines[ident].get(point, 0) + count
        elif kind == "branch":
            if excluded(rules, path, line, sources):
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
    missed = sorted(f"{ident[0]}:{ident[1]} {ident[3]}"
                    for ident, count in covers.items() if count == 0)
    return figures, (len(covers) - len(missed), len(covers), missed)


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
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", default="",
                        help="regex on test names, for trials only")
    parser.add_argument("--jobs", type=int,
                        default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()

    started = time.time()
    failures = []
    tests = [test for test in select_tests()
             if re.search(args.only, test["name"])]
    others = [test["name"] for test in read_list(
        os.path.join(ROOT, "dv", "top", "tests.list"), "top")
        if test["gen"] and test["name"].split("/", 1)[1] not in TOP_STIMULUS]
    print(f"top-level stimulus tests outside the set, for run time: "
          f"{len(others)}")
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
    order = sorted(builds, key=lambda key: builds[key]["group"] != "top")
    pending = [build_pool.submit(build, key, builds[key],
                                 4 if builds[key]["group"] == "top" else 2)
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
    for job in concurrent.futures.as_completed(runs):
        test, ok, reason, seconds = job.result()
        status = "PASS" if ok else "KNOWN" if test["name"] in known else \
            "FAIL"
        print(f"{status:6s} {test['name']:38s} {seconds:7.1f} s  {reason}",
              flush=True)
        if ok:
            data_files.append(os.path.join(
                BUILD, "run", test["name"].replace("/", "_"),
                "coverage.dat"))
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
        with open(os.path.join(BUILD, "uncovered.txt"), "w") as handle:
            handle.write("\n".join(report + ["", "cover properties not hit:"]
                                    + covers[2]) + "\n")
        for rule in rules:
            kind = rule["rule"]
            where = f"/{kind[1].pattern}/" if kind[0] == "pattern" else \
                f"{kind[1]}-{kind[2]}"
            print(f"excluded {rule['file']} {where}: {rule['hits']} points, "
                  f"{rule['reason']}")
            if rule["hits"] == 0:
                failures.append(f"exclusion of {rule['file']} matches no "
                                f"point")
        print(f"cover properties of the checkers hit: {covers[0]} of "
              f"{covers[1]}")
        # Under Verilator the frame covergroup counts no 9.6 kbaud frame in
        # runs made mostly of them, so its bins are left to the simulator.
        print("frame covergroup not counted: its Verilator bins disagree "
              "with the frames delivered")
        print(f"uncovered lines: {os.path.relpath(BUILD, ROOT)}/uncovered.txt"
              f", annotated sources: {os.path.relpath(BUILD, ROOT)}/annotate")
        line_text = f"{line_pct:.1f}"
        branch_text = f"{branch_pct:.1f}"
        met = line_pct >= TARGET and branch_pct >= TARGET
        print(f"target {TARGET:.0f} % of lines and branches: "
              f"{'MET' if met else 'MISSED'}")
    elif not failures:
        failures.append("no coverage data")

    print(f"run time {time.time() - started:.0f} s")
    for failure in failures:
        print(f"ERROR {failure}")
    print(f"coverage: line {line_text} %, branch {branch_text} % "
          f"(target 90 %)")
    return 1 if failures or not figures else 0


if __name__ == "__main__":
    sys.exit(main())
