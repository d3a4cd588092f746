#!/usr/bin/env python3
# ============================================================================
# prove_equivalent.py : equivalence proof of a surviving mutant
# ============================================================================
"""Copies the RTL as gold, applies one row of mutants.tsv to a second copy as
gate and runs the row's proof from dv/mutants/equiv, an eqy configuration or
a Yosys script."""

import argparse
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "tools"))

import run_mutants  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("--build", default="build/mutants")
    args = parser.parse_args()

    rows = [row for row in run_mutants.load(run_mutants.TABLE)
            if row["id"] == args.mutant]
    scripts = [name for name in (args.mutant + ".ys", args.mutant + ".eqy")
               if os.path.exists(os.path.join(ROOT, "dv", "mutants", "equiv",
                                              name))]
    if not rows or not scripts:
        print(f"{args.mutant}: no row or no proof script")
        return 1

    folder = os.path.join(ROOT, args.build, "equiv_" + args.mutant)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for side in ("gold", "gate"):
        shutil.copytree(os.path.join(ROOT, "rtl"),
                        os.path.join(folder, side, "rtl"))

    # The runner's own edit, so the proof sees the mutant that was run
    if not run_mutants.apply(rows[0], os.path.join(folder, "gate")):
        print(f"{args.mutant}: line not found")
        return 1

    for name in os.listdir(os.path.join(ROOT, "dv", "mutants", "equiv")):
        if name.startswith(args.mutant + "."):
            shutil.copy(os.path.join(ROOT, "dv", "mutants", "equiv", name),
                        folder)
    if scripts[0].endswith(".eqy"):
        command = ["eqy", "-f", "-j", "2", scripts[0]]
    else:
        command = ["yosys", "-q", "-l", "proof.log", "-s", scripts[0]]
    with open(os.path.join(folder, "proof.out"), "w") as handle:
        result = subprocess.run(command, cwd=folder, stdout=handle,
                                stderr=subprocess.STDOUT)
    print(f"{args.mutant}: " + ("equivalent" if result.returncode == 0
                                else "not proved"))
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
