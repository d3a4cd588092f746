#!/usr/bin/env python3
# ============================================================================
# run_mutants.py : apply each mutant to a copy and run its unit's tests
# ============================================================================
"""Reads dv/mutants/mutants.tsv, applies each one-line fault to a copy of the
repository and runs the tests of the unit in the simulator. A mutant is
killed when a test that passes on the unchanged copy fails by a check, an
assertion or the cycle watchdog. A build error or a wall-clock time-out is not
a kill."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.txt")
COPY = ["rtl", "dv", "tools", "include"]


def load(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                fields = line.rstrip("\n").split("\t")
                if len(fields) != 9:
                    raise SystemExit(f"unparsed mutant row: {line.strip()}")
                rows.append(dict(zip(["id", "unit", "kind", "file", "line",
                                      "operator", "old", "new", "tests"],
                                     fields)))
    return rows


def squeeze(text):
    return " ".join(text.split())


def apply(row, folder):
    path = os.path.join(folder, "rtl", row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    # Alignment changes of a formatter leave the statement in place
    old = squeeze(row["old"])
    hits = [i for i, line in enumerate(lines) if squeeze(line) == old]
    if not hits:
        return False
    target = min(hits, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = re.match(r"\s*", lines[target]).group(0)
    lines[target] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def copy_tree(folder):
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for name in COPY:
        shutil.copytree(os.path.join(ROOT, name), os.path.join(folder, name),
                        ignore=shutil.ignore_patterns("__pycache__"))


def run_tests(folder, tests, timeout):
    test_list = os.path.join("dv", "unit", tests, "tests.list")
    result = subprocess.run([sys.executable, "tools/run_tests.py", "--jobs",
                             "2", "--build", "build/test", "--timeout",
                             str(timeout), test_list], cwd=folder,
                            capture_output=True, text=True)
    failed = [line for line in result.stdout.splitlines()
              if line.startswith("FAIL")]
    if not failed and not re.search(r"^[1-9]\d* passed, 0 failed$",
                                    result.stdout, re.M):
        tail = (result.stdout + result.stderr).strip().splitlines() or ["?"]
        failed = ["FAIL   runner " + tail[-1]]
    return failed


def baseline(tests, build, timeout):
    folder = os.path.join(build, "base_" + tests)
    copy_tree(folder)
    return tests, run_tests(folder, tests, timeout)


def run(row, build, timeout):
    folder = os.path.join(build, row["id"])
    copy_tree(folder)
    if not apply(row, folder):
        return row, "GONE", "line not found"
    test_list = os.path.join("dv", "unit", row["tests"], "tests.list")
    with open(os.path.join(folder, test_list)) as handle:
        first = next(line.split() for line in handle
                     if line.strip() and not line.startswith("#"))
    lint = subprocess.run(["poppy", "sim", "--lint-only", "-f",
                           os.path.join("dv", "unit", row["tests"], "tb.f"),
                           "--top", first[1]], cwd=folder,
                          capture_output=True, text=True)
    if lint.returncode != 0:
        return row, "NOBUILD", (lint.stdout + lint.stderr).strip()[-160:]
    failed = run_tests(folder, row["tests"], timeout)
    if any(line.split()[1] == "runner" for line in failed):
        return row, "NORUN", failed[0][14:]
    caught = [line for line in failed if "wall-clock time-out" not in line]
    if caught:
        return row, "KILLED", caught[0].split()[1]
    if failed:
        return row, "TIMEOUT", failed[0].split()[1]

    # A waiver that rests on a proof holds only while the proof does
    proofs = os.path.join(ROOT, "dv", "mutants", "equiv")
    if any(os.path.exists(os.path.join(proofs, row["id"] + suffix))
           for suffix in (".ys", ".eqy")):
        proof = subprocess.run([sys.executable,
                                "dv/mutants/prove_equivalent.py", row["id"],
                                "--build", os.path.relpath(folder, ROOT)],
                               cwd=ROOT, capture_output=True, text=True)
        if proof.returncode != 0:
            return row, "SURVIVED", "equivalence proof fails"
    return row, "SURVIVED", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--only", default="")
    parser.add_argument("--timeout", type=int, default=300)
    args = parser.parse_args()

    rows = load(TABLE)
    if args.only:
        rows = [row for row in rows if re.search(args.only, row["id"])]
    if not rows:
        print("no mutant selected")
        print("0 passed, 1 failed")
        return 1
    waived = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    name, _, reason = line.strip().partition(" ")
                    waived[name] = reason
    if len(waived) > 2:
        print("more than two waived mutants")
        print("0 passed, 1 failed")
        return 1

    passed = failed = 0
    build = os.path.join(ROOT, args.build)

    # Unchanged copy first, so a test that already fails kills nothing
    broken = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = [pool.submit(baseline, tests, build, args.timeout)
                for tests in sorted({row["tests"] for row in rows})]
        for job in concurrent.futures.as_completed(jobs):
            tests, failures = job.result()
            if failures:
                broken[tests] = failures[0].split()[1]
                print(f"BASE   {tests} fails unchanged: {broken[tests]}",
                      flush=True)

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = [pool.submit(run, row, build, args.timeout) for row in rows
                if row["tests"] not in broken]
        for row in rows:
            if row["tests"] in broken:
                failed += 1
                print(f"FAIL   {row['id']} {row['unit']:12s} BASELINE "
                      f"{broken[row['tests']]}", flush=True)
        for job in concurrent.futures.as_completed(jobs):
            row, verdict, detail = job.result()
            if verdict == "KILLED" or (verdict == "SURVIVED" and not detail
                                       and row["id"] in waived):
                passed += 1
                note = "waived: " + waived[row["id"]] \
                    if verdict == "SURVIVED" else "by " + detail
                print(f"PASS   {row['id']} {row['unit']:12s} {verdict:8s} {note}",
                      flush=True)
            else:
                failed += 1
                print(f"FAIL   {row['id']} {row['unit']:12s} {verdict:8s} {detail}",
                      flush=True)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
