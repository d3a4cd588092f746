#!/usr/bin/env python3
# ============================================================================
# context_check.py : context bits per channel of both tops
# ============================================================================
"""Sums the context bits per channel of both tops at 128 channels, as read
from the design elaborated by slang, and compares them with their limits.
What counts is listed in the Mintaka-RX microarchitecture, section 4, and the
Mintaka-DS microarchitecture, section 8. Anything that cannot be read fails."""

import argparse
import json
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CHANNELS = 128

# ----------------------------------------------------------------------------
# Limits in bits per channel
# ----------------------------------------------------------------------------
# The requirement asks for about 1.2 kbit per channel, which neither top
# meets. These are the listed misses that the context must not exceed.
LIMITS = {
    "mtk_rx_top": 1768,
    "mtk_ds_top": 3783,
}

BANK_MODULE = "mtk_ctx_bank"
RAM_MODULES = ("mtk_sram_1p", "mtk_sram_2p")

# ----------------------------------------------------------------------------
# Arrays outside the banks
# ----------------------------------------------------------------------------
# RAMs by instance path below the top, with their name in the context table
CONTEXT_RAMS = {
    "u_fll_timing.u_fll_history": "fll history",
    "u_track.u_fll_history":      "fll history",
    "u_search.u_line.u_array":    "search line",
    "u_track.u_handoff":          "handoff store",
}

# RAMs that hold no channel state, with the reason
OTHER_RAMS = {
    "u_input_sched.u_fifo":                "input FIFO",
    "u_frame_out.u_header_ram":            "frame headers",
    "u_frame_out.u_page_ram":              "frame payload pages",
    "u_frame_out.u_frame_queue.u_store":   "frame queue",
    "u_regs.u_store.u_ram":                "registers, listed apart",
}

# Flip-flop vectors of one field per channel, by top
FLOP_ARRAYS = {
    "mtk_rx_top": {
        "u_ctx_engine.ev_bound_reg": "event targets",
    },
    "mtk_ds_top": {
        "u_ctx_engine.ev_bound_reg": "event targets",
        "u_track.pending_reg":       "handoff pending",
        "u_track.lock_flag_reg":     "lock flag",
    },
}


class CheckError(Exception):
    pass


# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
def elaborate(top, folder):
    out = os.path.join(folder, top + ".json")
    command = ["slang", "--top", top, "-f", os.path.join("rtl", top + ".f"),
               os.path.join("dv", "models", "macros_blackbox.v"),
               f"-GNUM_CHANNELS={CHANNELS}", "--ast-json", out, "-q"]
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    except OSError as error:
        raise CheckError(f"{top}: slang cannot run: {error}")
    if result.returncode != 0:
        lines = (result.stdout + result.stderr).strip().splitlines() or ["?"]
        errors = [line for line in lines if "error" in line]
        raise CheckError(f"{top}: elaboration failed: {(errors or lines)[0]}")
    try:
        with open(out) as handle:
            return json.load(handle)
    except (OSError, ValueError) as error:
        raise CheckError(f"{top}: AST not readable: {error}")


def number(text, where):
    """Value of a parameter as slang prints it (128, 7'd64, 32'sh1f)."""
    match = re.fullmatch(r"(?:\d+)?'s?([bodhBODH])([0-9a-fA-F_xzXZ]+)|(-?\d+)",
                         str(text).strip())
    if not match:
        raise CheckError(f"{where}: value {text!r} not readable")
    if match.group(3) is not None:
        return int(match.group(3))
    digits = match.group(2).replace("_", "")
    if re.search(r"[xzXZ]", digits):
        raise CheckError(f"{where}: value {text!r} not known")
    return int(digits, {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(1).lower()])


def index_bodies(node, bodies):
    """Instances with equal parameters share one body, which slang prints
    once and names by its address elsewhere."""
    if isinstance(node, list):
        for item in node:
            index_bodies(item, bodies)
    elif isinstance(node, dict):
        if node.get("kind") == "InstanceBody" and "addr" in node:
            bodies[node["addr"]] = node
        for value in node.values():
            if isinstance(value, (dict, list)):
                index_bodies(value, bodies)


def body_of(instance, bodies, where):
    body = instance.get("body")
    if isinstance(body, str):
        key = body.split()[0]
        if not key.isdigit() or int(key) not in bodies:
            raise CheckError(f"{where}: instance body {body!r} not found")
        body = bodies[int(key)]
    if not isinstance(body, dict):
        raise CheckError(f"{where}: instance body not readable")
    return body


def module_of(body):
    return str(body.get("definition", "")).split()[-1]


def parameters(body, where):
    values = {}
    for member in body.get("members", []):
        if member.get("kind") == "Parameter" and "value" in member:
            values[member["name"]] = member["value"]
    for name in ("DEPTH", "WIDTH"):
        if name not in values:
            raise CheckError(f"{where}: parameter {name} not found")
    return number(values["DEPTH"], where + ".DEPTH"), \
        number(values["WIDTH"], where + ".WIDTH")


def scan(node, path, found, bodies):
    """Collects the banks and RAMs and the variables of every scope, by
    instance path below the top."""
    if isinstance(node, list):
        for item in node:
            scan(item, path, found, bodies)
        return
    if not isinstance(node, dict) or node.get("isUninstantiated"):
        return
    if node.get("kind") == "Instance":
        inner = f"{path}.{node['name']}"
        body = body_of(node, bodies, inner.lstrip("."))
        module = module_of(body)
        if module == BANK_MODULE or module in RAM_MODULES:
            found["arrays"].append((inner.lstrip("."), module, body))
            return
        scan(body.get("members", []), inner, found, bodies)
        return
    if node.get("kind") == "Variable":
        found["variables"][f"{path}.{node['name']}".lstrip(".")] = node.get("type", "")
    for value in node.values():
        if isinstance(value, (dict, list)):
            scan(value, path, found, bodies)


def top_instance(ast, top):
    for member in ast.get("design", {}).get("members", []):
        if member.get("kind") == "Instance" and member.get("name") == top:
            return member
    raise CheckError(f"{top}: top instance not in the AST")


def per_channel(bits, where):
    if bits % CHANNELS != 0:
        raise CheckError(f"{where}: {bits} bits are not a whole number per channel")
    return bits // CHANNELS


def flop_width(type_text, where):
    match = re.fullmatch(r"(?:reg|logic|bit)\s*\[(\d+):(\d+)\]", type_text.strip())
    if not match:
        raise CheckError(f"{where}: type {type_text!r} not readable")
    return abs(int(match.group(1)) - int(match.group(2))) + 1


# ----------------------------------------------------------------------------
# Context of one top
# ----------------------------------------------------------------------------
def context_rows(top, ast):
    bodies = {}
    index_bodies(ast, bodies)
    found = {"arrays": [], "variables": {}}
    top_body = body_of(top_instance(ast, top), bodies, top)
    scan(top_body.get("members", []), "", found, bodies)
    rows = []
    for path, module, body in found["arrays"]:
        depth, width = parameters(body, f"{top}.{path}")
        if module == BANK_MODULE:
            name = "bank"
        elif path in CONTEXT_RAMS:
            name = CONTEXT_RAMS[path]
        elif path in OTHER_RAMS:
            continue
        else:
            raise CheckError(f"{top}.{path}: {module} is neither context nor "
                             "listed as outside it")
        rows.append((path, name, f"{depth} x {width}",
                     per_channel(depth * width, f"{top}.{path}")))
    if not any(name == "bank" for _, name, _, _ in rows):
        raise CheckError(f"{top}: no {BANK_MODULE} instance found")
    for path, name in FLOP_ARRAYS[top].items():
        if path not in found["variables"]:
            raise CheckError(f"{top}.{path}: {name} not found")
        width = flop_width(found["variables"][path], f"{top}.{path}")
        rows.append((path, name, f"{width} flip-flops",
                     per_channel(width, f"{top}.{path}")))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="build/context",
                        help="folder of the elaborated ASTs")
    parser.add_argument("tops", nargs="*", default=sorted(LIMITS))
    args = parser.parse_args()

    folder = os.path.join(ROOT, args.out)
    os.makedirs(folder, exist_ok=True)
    failures = []
    for top in args.tops:
        if top not in LIMITS:
            failures.append(f"{top} has no limit")
            continue
        try:
            rows = context_rows(top, elaborate(top, folder))
        except CheckError as error:
            print(f"FAIL {error}")
            failures.append(str(error))
            continue

        total = sum(row[3] for row in rows)
        print(f"{top} at {CHANNELS} channels, bits per channel")
        print(f"  {'Instance':44s} {'Array':16s} {'Depth x width':18s} {'Bits':>6s}")
        for path, name, shape, bits in sorted(rows):
            print(f"  {path:44s} {name:16s} {shape:18s} {bits:6d}")
        print(f"  {'Total':44s} {'':16s} {'limit ' + str(LIMITS[top]):18s} {total:6d}")
        verdict = "PASS" if total <= LIMITS[top] else "FAIL"
        print(f"{verdict} {top}: {total} bits per channel, limit {LIMITS[top]}")
        if verdict == "FAIL":
            failures.append(f"{top} {total} bits (limit {LIMITS[top]})")

    if failures:
        print("context check failed: " + ", ".join(failures))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
