#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : sign-off summary of the layout runs
# ============================================================================
"""Print routing, DRC, corner timing, cells and area of every layout run.

Each argument is one run, given as BUILD:TOP:REPORTS_DIR:LOGS_DIR. A
missing report or section, or a line that does not parse, is an error. The
exit status is 1 if any run has a clock slower than 450 MHz, an unrouted
net, a router DRC violation, an unconstrained endpoint or port, or negative
setup or hold slack at any corner.
"""

import argparse
import math
import re
import sys
from pathlib import Path

from report import ReportError, read_text

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
CLOCK_MHZ = 450

NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"
SIGNOFF_LINES = [
    ("clock", re.compile(r"^clock (\S+) period " + NUMBER + "$")),
    ("timing", re.compile(r"^timing (\S+) (setup|hold) worst " + NUMBER + " total " + NUMBER + "$")),
    ("unconstrained", re.compile(r"^unconstrained (\d+)$")),
    ("nets", re.compile(r"^nets signal (\d+) unrouted (\d+)$")),
    ("cells", re.compile(r"^cells (\d+) flops (\d+) macros (\d+)$")),
    ("area", re.compile(r"^area core " + NUMBER + " cells " + NUMBER + " utilization " + NUMBER + "$")),
]
VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")


# ----------------------------------------------------------------------------
# Reports of one run
# ----------------------------------------------------------------------------
def parse_signoff(path):
    run = {"timing": {}, "clocks": {}}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        for kind, pattern in SIGNOFF_LINES:
            match = pattern.match(line.strip())
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: unparsed line")
        if kind == "clock":
            name, period = match.groups()
            run["clocks"][name] = float(period)
        elif kind == "timing":
            corner, check, worst, total = match.groups()
            run["timing"][(corner, check)] = (float(worst), float(total))
        elif kind == "unconstrained":
            run["unconstrained"] = int(match.group(1))
        elif kind == "nets":
            run["nets"], run["unrouted"] = map(int, match.groups())
        elif kind == "cells":
            run["cells"], run["flops"], run["macros"] = map(int, match.groups())
        else:
            run["core_area"], run["cell_area"], run["utilization"] = map(float, match.groups())
    for key in ("unconstrained", "nets", "cells", "core_area"):
        if key not in run:
            raise ReportError(f"{path}: no {key} line")
    if not run["clocks"]:
        raise ReportError(f"{path}: no clock line")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in run["timing"]:
                raise ReportError(f"{path}: no {check} timing at corner {corner}")
    return run


def parse_violations(path):
    """Return the violation count after the router's last iteration."""
    counts = VIOLATIONS.findall(read_text(path))
    if not counts:
        raise ReportError(f"{path}: no violation count of the detailed router")
    return int(counts[-1])


def load_run(spec):
    fields = spec.split(":")
    if len(fields) != 4:
        raise ReportError(f"bad run {spec}")
    build, top, reports, logs = fields
    run = parse_signoff(Path(reports) / "6_lbp_signoff.txt")
    run["build"] = build
    run["top"] = top
    run["drc"] = parse_violations(Path(logs) / "5_2_route.log")
    return run


def failures(run):
    found = []
    for name, period in sorted(run["clocks"].items()):
        if period > 1e6 / CLOCK_MHZ:
            found.append(f"clock {name} period {period:.1f} ps, slower than {CLOCK_MHZ} MHz")
    if run["unrouted"]:
        found.append(f"{run['unrouted']} unrouted nets")
    if run["drc"]:
        found.append(f"{run['drc']} DRC violations")
    if run["unconstrained"]:
        found.append(f"{run['unconstrained']} unconstrained endpoints or ports")

    # A slack between -0.05 ps and zero is written as -0.0, still negative
    for (corner, check), (worst, _) in sorted(run["timing"].items()):
        if math.copysign(1.0, worst) < 0:
            found.append(f"{check} slack {worst:.1f} ps at {corner}")
    return found


# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("runs", nargs="+", help="BUILD:TOP:REPORTS_DIR:LOGS_DIR")
    args = parser.parse_args()

    runs = []
    error = False
    for spec in args.runs:
        try:
            runs.append(load_run(spec))
        except ReportError as problem:
            print(f"pnr_report: {problem}", file=sys.stderr)
            error = True

    header = (f"{'Build':8} {'Run':15} {'Cells':>7} {'Flops':>6} {'Macros':>6} "
              f"{'Core um2':>9} {'Util %':>6}")
    for corner in CORNERS:
        header += f" {corner + ' setup':>9} {corner + ' TNS':>8} {corner + ' hold':>8} {corner + ' THS':>8}"
    header += f" {'DRC':>4} {'Nets':>7} {'Unrouted':>8}"
    print(header)
    for run in runs:
        line = (f"{run['build']:8} {run['top']:15} {run['cells']:7,d} {run['flops']:6,d} "
                f"{run['macros']:6d} {run['core_area']:9.0f} {run['utilization']:6.1f}")
        for corner in CORNERS:
            setup, setup_total = run["timing"][(corner, "setup")]
            hold, hold_total = run["timing"][(corner, "hold")]
            line += f" {setup:9.1f} {setup_total:8.1f} {hold:8.1f} {hold_total:8.1f}"
        line += f" {run['drc']:4d} {run['nets']:7,d} {run['unrouted']:8d}"
        print(line)

    print()
    for run in runs:
        found = failures(run)
        verdict = "met" if not found else "NOT MET: " + ", ".join(found)
        print(f"{run['build']} {run['top']}: {verdict}")
        error = error or bool(found)
    return 1 if error else 0


if __name__ == "__main__":
    sys.exit(main())
