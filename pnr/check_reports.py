#!/usr/bin/env python3
# ============================================================================
# check_reports.py : read the layout's reports and fail on any violation
# ============================================================================
"""Usage: check_reports.py PNR_BUILD

Prints the figures of the routed design and exits 1 on a missing report, a
line it cannot parse or a violation."""

import os
import re
import sys

DESIGN = "ihp-sg13g2/mtk_rx_top/base"
CORNERS = ("slow", "fast")
FIGURE = re.compile(r"^(\w+)\s+(\w+)\s+(\S+)$")
STEP = re.compile(r"^(smoke|reset_x|equivalence)\s+(PASS|FAIL)\b\s*(.*)$")

# Routed hold slack that every corner must keep over the SDC's uncertainty
HOLD_MARGIN = 0.2

problems = []


def read_lines(path):
    if not os.path.isfile(path):
        problems.append(f"missing report {path}")
        return []
    with open(path, errors="replace") as handle:
        return [line.rstrip("\n") for line in handle]


def read_figures(path):
    figures = {}
    for line in read_lines(path):
        match = FIGURE.match(line.strip())
        if not match:
            problems.append(f"unparsed line in {path}: {line}")
            continue
        name, scope, value = match.groups()
        figures[(name, scope)] = value
    return figures


def number(figures, name, scope):
    value = figures.get((name, scope))
    if value is None:
        problems.append(f"no figure {name} {scope}")
        return None
    try:
        return float(value)
    except ValueError:
        problems.append(f"figure {name} {scope} is not a number: {value}")
        return None


def route_drc_count(path):
    # Each marker of the detailed router's report starts with this line
    lines = read_lines(path)
    count = sum(1 for line in lines if line.startswith("violation type:"))
    for line in lines:
        if line and not line.startswith((" ", "\t", "violation type:",
                                         "srcs:", "bbox", "comment")):
            problems.append(f"unparsed line in {path}: {line}")
            break
    return count


def check_setup_findings(path):
    findings = [line for line in read_lines(path)
                if line.strip() and not line.startswith("generated-by:")]
    for line in findings[:10]:
        problems.append(f"constraint check: {line}")
    return len(findings)


def read_steps(path):
    steps = {}
    for line in read_lines(path):
        match = STEP.match(line.strip())
        if not match:
            problems.append(f"unparsed line in {path}: {line}")
            continue
        steps[match.group(1)] = (match.group(2), match.group(3))
    return steps


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    build = sys.argv[1]
    reports = os.path.join(build, "flow/reports", DESIGN)
    figures = read_figures(os.path.join(reports, "signoff_figures.txt"))
    rows = []

    # Cells and area
    for name, label, style in (
            ("standard_cells", "Standard cells", ",.0f"),
            ("macros", "SRAM macros", ".0f"),
            ("cell_area_um2", "Cell and macro area (um2)", ",.0f"),
            ("core_area_um2", "Core area (um2)", ",.0f"),
            ("utilization_pct", "Utilization (%)", ".1f")):
        value = number(figures, name, "all")
        rows.append((label, "" if value is None else format(value, style), ""))
    rows.append(("Die (um)", figures.get(("die_um", "all"), "?"), ""))

    # Timing
    for corner in CORNERS:
        for name, label, limit in (
                ("setup_slack", "Worst setup slack", 0.0),
                ("hold_slack", "Worst hold slack", HOLD_MARGIN)):
            value = number(figures, name, corner)
            verdict = f"at least {limit:.3f}"
            if value is not None and value < limit:
                verdict = f"VIOLATION, under {limit:.3f}"
                problems.append(f"{label.lower()} at {corner}: {value:.3f} ns,"
                                f" under {limit:.3f} ns")
            rows.append((f"{label}, {corner} (ns)",
                         "" if value is None else f"{value:.3f}", verdict))
    if ("reset_timed", "all") in figures:
        problems.append("paths from rst_n are not timed")
        rows.append(("Reset setup slack (ns)", "not timed", "VIOLATION"))
    else:
        value = number(figures, "reset_setup_slack", "all")
        rows.append(("Reset setup slack (ns)",
                     "" if value is None else f"{value:.3f}",
                     "VIOLATION" if value is not None and value < 0 else ""))
        if value is not None and value < 0:
            problems.append(f"reset setup slack {value:.3f} ns")
    for name in ("max_slew_violations", "max_capacitance_violations",
                 "max_fanout_violations"):
        value = number(figures, name, "all")
        if value:
            problems.append(f"{name}: {value:g}")
        rows.append((name.replace("_", " ").capitalize(),
                     "" if value is None else f"{value:g}",
                     "VIOLATION" if value else ""))
    findings = check_setup_findings(os.path.join(reports,
                                                 "signoff_check_setup.txt"))
    rows.append(("Constraint check findings", str(findings),
                 "VIOLATION" if findings else ""))

    # Routing
    drc = route_drc_count(os.path.join(reports, "5_route_drc.rpt"))
    if drc:
        problems.append(f"router DRC violations: {drc}")
    rows.append(("Router DRC violations", str(drc), "VIOLATION" if drc else ""))
    unrouted = number(figures, "unrouted_nets", "all")
    if unrouted:
        problems.append(f"unrouted nets: {unrouted:g}")
    rows.append(("Unrouted nets", "" if unrouted is None else f"{unrouted:g}",
                 "VIOLATION" if unrouted else ""))

    # Equivalence and gate-level simulation
    steps = read_steps(os.path.join(build, "equiv/result.txt"))
    steps.update(read_steps(os.path.join(build, "gate/results.txt")))
    for name, label in (("equivalence", "Routed netlist equals RTL"),
                        ("smoke", "Gate-level smoke test"),
                        ("reset_x", "Gate-level reset from X")):
        verdict, note = steps.get(name, ("FAIL", "no result"))
        if verdict != "PASS":
            problems.append(f"{label}: {note}")
        rows.append((label, verdict, note))

    width = max(len(row[0]) for row in rows)
    for label, value, note in rows:
        print(f"{label:{width}s}  {value:>12s}  {note}")
    for problem in problems:
        print(f"FAIL: {problem}")
    print("pnr check: " + ("FAIL" if problems else "PASS"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
