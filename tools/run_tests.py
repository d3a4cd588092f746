#!/usr/bin/env python3
# ============================================================================
# run_tests.py : run the listed tests in the simulator
# ============================================================================
"""Runs every test of the given tests.list files and prints one line per test
and a closing 'N passed, N failed' line. Tests named in the known-issues list
run like the others but do not count as failures."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SIM = ["poppy", "sim"]


def read_list(path):
    tests = []
    folder = os.path.dirname(path)
    group = os.path.basename(folder)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = shlex.split(line)
            if len(words) < 3 or not words[2].isdigit():
                raise SystemExit(f"{path}:{number}: unparsed line: {line}")
            if len(words) < 3:
                raise SystemExit(f"{path}:{number}: unparsed line: {line}")
            test = {"name": f"{group}/{words[0]}", "top": words[1],
                    "seed": words[2], "filelist": os.path.join(folder, "tb.f"),
                    "gen": None, "post": None, "plusargs": [], "params": [],
                    "compare": None, "script": None}
            # A top that is a Python script is run instead of the simulator
            if words[1].endswith(".py"):
                test["script"] = words[1]
                if len(words) > 3:
                    raise SystemExit(f"{path}:{number}: a script test takes "
                                     "no options")
            for word in words[3:]:
                if word.startswith("compare="):
                    test["compare"] = [f"{group}/{name}"
                                       for name in word[8:].split(",")]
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


def folder_of(build, name):
    return os.path.join(build, name.replace("/", "_"))


def compare(test, build, outcome):
    """Compares the received frames of two finished tests bit for bit."""
    first, second = test["compare"]
    for name in (first, second):
        if not outcome.get(name, False):
            return test, False, f"{name} did not pass", 0.0
    result = subprocess.run([sys.executable, "dv/model/check_results.py",
                             "--compare", folder_of(build, first),
                             folder_of(build, second)], cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode != 0:
        tail = (result.stdout.strip().splitlines() or ["?"])[-1]
        return test, False, "compare: " + tail, 0.0
    return test, True, "", 0.0


def run_script(test, folder, timeout):
    """Runs a script test, which passes on exit 0 with TEST PASSED."""
    start = time.time()
    log = os.path.join(folder, "check.log")
    try:
        with open(log, "w") as handle:
            result = subprocess.run([sys.executable, test["script"], "--out",
                                     os.path.relpath(folder, ROOT)], cwd=ROOT,
                                    stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
    except subprocess.TimeoutExpired:
        return test, False, f"wall-clock time-out after {timeout} s", \
            time.time() - start
    with open(log, errors="replace") as handle:
        lines = handle.read().strip().splitlines() or ["no output"]
    if result.returncode != 0 or "TEST PASSED" not in lines:
        return test, False, lines[-1][:200], time.time() - start
    return test, True, "", time.time() - start


def run(test, build, timeout):
    folder = folder_of(build, test["name"])
    os.makedirs(folder, exist_ok=True)
    if test["script"]:
        return run_script(test, folder, timeout)
    log = os.path.join(folder, "sim.log")
    start = time.time()
    if test["gen"]:
        script, _, scenario = test["gen"].rpartition(":")
        script = script or "dv/model/gen_stimulus.py"
        command = [sys.executable, script, "--scenario", scenario, "--seed",
                   test["seed"], "--out", folder]
        result = subprocess.run(command, cwd=ROOT, capture_output=True,
                                text=True)
        if result.returncode != 0:
            return test, False, "stimulus generation failed: " + \
                (result.stderr.strip().splitlines() or ["?"])[-1], 0.0
    command = SIM + ["-f", test["filelist"], "--top", test["top"], "--seed",
                     test["seed"], f"+stim_dir={folder}"] + test["params"] + \
        test["plusargs"]
    try:
        with open(log, "w") as handle:
            result = subprocess.run(command, cwd=ROOT, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        return test, False, f"wall-clock time-out after {timeout} s", \
            time.time() - start
    with open(log, errors="replace") as handle:
        text = handle.read()
    if code != 0 or "TEST PASSED" not in text:
        lines = [line for line in text.splitlines()
                 if re.search(r"error|fatal|fail", line, re.I)]
        reason = lines[0] if lines else f"exit {code}, no TEST PASSED"
        return test, False, reason[:200], time.time() - start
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--only", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--timeout", type=int, default=3000)
    parser.add_argument("--known", default="dv/known_issues.txt")
    args = parser.parse_args()

    tests = []
    for path in args.lists:
        tests += read_list(path)
    if args.only:
        tests = [test for test in tests if re.search(args.only, test["name"])]
    if not tests:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1
    known = read_known(os.path.join(ROOT, args.known))
    build = os.path.join(ROOT, args.build)

    counts = {"passed": 0, "failed": 0, "known": 0}
    outcome = {}

    def report(test, ok, reason, seconds):
        name = test["name"]
        outcome[name] = ok
        if ok:
            counts["passed"] += 1
            note = "  (listed as known issue, now passes)" \
                if name in known else ""
            print(f"PASS   {name:40s} {seconds:7.1f} s{note}", flush=True)
        elif name in known:
            counts["known"] += 1
            print(f"KNOWN  {name:40s} {seconds:7.1f} s  {reason}", flush=True)
        else:
            counts["failed"] += 1
            print(f"FAIL   {name:40s} {seconds:7.1f} s  {reason}", flush=True)

    simulated = [test for test in tests if not test["compare"]]
    compared = [test for test in tests if test["compare"]]
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = [pool.submit(run, test, build, args.timeout)
                for test in simulated]
        for job in concurrent.futures.as_completed(jobs):
            report(*job.result())
    for test in compared:
        report(*compare(test, build, outcome))
    passed, failed, known_failed = (counts["passed"], counts["failed"],
                                    counts["known"])
    print(f"known issues failing: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
