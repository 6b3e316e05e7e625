#!/usr/bin/env python3
# ============================================================================
# report.py : per-unit synthesis and timing summary
# ============================================================================
"""Print cells, flip-flops, macros and worst setup slack per unit.

Each argument is one flow run, given as BUILD:TOP:REPORTS_DIR:RESULTS_DIR.
A run of lbp_top is split into its top-level instances. A run of a unit
module is that unit. Kept submodules are counted once per instance, and the
sum must agree with the hierarchy totals of the Yosys statistics. A missing
report, section or value is an error.
"""

import argparse
import re
import sys
from pathlib import Path

FLOP_CELL = re.compile(r"DFF|DHL|DLL")
MACRO_CELL = re.compile(r"^fake(ram|regfile)")

# Pipeline structures with a named stage: a pattern over the endpoint names
# of a whole run, and one over those of each unit run that holds it
CN1_REGS = r"cnp_(quad_min[12]|quad_idx|sign|slot_valid|seg_parity|syn_bit|seg_ord)_cn2"
CN2_REGS = r"cnp_row_(min1|min2|edge|parity)"
STRUCTURES = [
    ("Bank routing and conflict check (DEC to PC)",
     r"^u_edge_mem/.*(conflict_pc_q|bank_(en|lane|entry)_pc_q|slot_(valid|bank)_pc_q)",
     {"lbp_edge_mem": r"(conflict_pc_q|bank_(en|lane|entry)_pc_q|slot_(valid|bank)_pc_q)"}),
    ("Posterior bank read (HZ to RX)", r"^u_vpu/.*(post_rx_q|bit_rx_q)",
     {"lbp_vpu": r"(post_rx_q|bit_rx_q)"}),
    ("Posterior entries: fold, write-back, sweeps", r"^u_vpu/.*u_bank[./]",
     {"lbp_vpu": r"u_bank[./]", "lbp_vpu_bank": r"."}),
    ("PC: interlock terms", r"^u_vpu/.*hazard_(q|hz)\S*\$", {"lbp_vpu": r"hazard_(q|hz)\S*\$"}),
    ("RX: read crossbar, Q = P - R", r"^u_vpu/.*(q_cn1_q|r_cn1_q)",
     {"lbp_vpu": r"(q_cn1_q|r_cn1_q)"}),
    ("CN1: saturation, min tree levels 1 and 2", r"^u_cnp_array/.*" + CN1_REGS,
     {"lbp_cnp_array": CN1_REGS}),
    ("CN2: min tree level 3, row merge", r"^u_cnp_array/.*" + CN2_REGS,
     {"lbp_cnp_array": CN2_REGS}),
    ("FN: normalization into the row queue", r"^u_cnp_array/.*u_rowq[./]",
     {"lbp_cnp_array": r"u_rowq[./]"}),
    ("OUT queue: pointers and RAM tiles", r"^u_vpu/.*u_out_queue[./]",
     {"lbp_vpu": r"u_out_queue[./]"}),
    # The per-plane loads of the WX step register leave its flip-flops named
    # after the crossbar's plane_step wires
    ("OUT: R' - R", r"^u_vpu/.*((value|step)_wx_q|g_wx_plane\[\d+\]\.plane_step)",
     {"lbp_vpu": r"((value|step)_wx_q|g_wx_plane\[\d+\]\.plane_step)"}),
    ("WX: write crossbar", r"^u_vpu/.*wb_(step|entry|en)_q",
     {"lbp_vpu": r"wb_(step|entry|en)_q"}),
    ("Posterior sweeps", r"^u_vpu/.*(u_sweep[./]|_sw[0-9]_q)",
     {"lbp_vpu": r"(u_sweep[./]|_sw[0-9]_q|^vpu_cand_sw1)", "lbp_vpu_sweep": r"."}),
    ("Best-bit read port", r"^u_vpu/.*best_rd_data\S*\$", {"lbp_vpu": r"best_rd_data\S*\$"}),
]


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"empty report {path}")
    return text


def clean_name(name):
    return name.strip().strip("'").lstrip("\\")


# ----------------------------------------------------------------------------
# Yosys statistics
# ----------------------------------------------------------------------------
def parse_stat(path):
    """Return {module: {"cells": {type: count}, "subs": {type: count}}}."""
    text = read_text(path)
    modules = {}
    current = None
    section = None
    hierarchy = None
    for line in text.splitlines():
        header = re.match(r"^=== (.+) ===$", line.strip())
        if header:
            name = clean_name(header.group(1))
            current = None if name == "design hierarchy" else name
            if current is not None:
                modules[current] = {"cells": {}, "subs": {}, "area": None}
            else:
                hierarchy = {"cells": None, "area": None}
            section = None
            continue
        if current is None:
            if hierarchy is not None:
                count = re.match(r"^\s+(\d+)\s+\S+\s+cells\s*$", line)
                if count:
                    hierarchy["cells"] = int(count.group(1))
                area = re.match(r"^\s+Chip area for top module (\S+): ([0-9.]+)", line)
                if area:
                    hierarchy["area"] = (clean_name(area.group(1)), float(area.group(2)))
            continue
        row = re.match(r"^\s+(\d+)\s+(\S+)\s+(cells|submodules)\s*$", line)
        if row:
            section = row.group(3)
            continue
        row = re.match(r"^\s+(\d+)\s+(\S+)\s{3,}(\S+)\s*$", line)
        if row and section is not None:
            table = "cells" if section == "cells" else "subs"
            modules[current][table][clean_name(row.group(3))] = int(row.group(1))
            continue
        area = re.match(r"^\s+Chip area for module (\S+): ([0-9.]+)", line)
        if area:
            modules[current]["area"] = float(area.group(2))
            section = None
            continue
        if re.match(r"^\s+\d+\s+\S+\s+\S", line) is None:
            section = None
    if not modules:
        raise ReportError(f"no module sections in {path}")
    for name, module in modules.items():
        if module["area"] is None:
            raise ReportError(f"no chip area line for module {name} in {path}")
    if hierarchy is not None:
        if hierarchy["cells"] is None or hierarchy["area"] is None:
            raise ReportError(f"cell count or top area missing in the hierarchy of {path}")
        modules[None] = hierarchy
    return modules


def check_hierarchy(modules, top, path):
    """Compare the summed instances with the totals Yosys gives, if any."""
    hierarchy = modules.get(None)
    if hierarchy is None:
        return
    cells, _, _, area = totals(modules, top)
    name, top_area = hierarchy["area"]
    if name != top or cells != hierarchy["cells"] or abs(area - top_area) > 1e-3 * top_area:
        raise ReportError(f"summed instances of {top} ({cells:,d} cells, {area:.0f} um2) "
                          f"disagree with the hierarchy totals in {path}")


def totals(modules, name, memo=None):
    memo = {} if memo is None else memo
    if name in memo:
        return memo[name]
    if name not in modules:
        raise ReportError(f"module {name} has no statistics section")
    module = modules[name]
    cells = sum(module["cells"].values())
    flops = sum(n for t, n in module["cells"].items() if FLOP_CELL.search(t))
    macros = sum(n for t, n in module["cells"].items() if MACRO_CELL.search(t))
    area = module["area"]
    for sub, count in module["subs"].items():
        sub_cells, sub_flops, sub_macros, sub_area = totals(modules, sub, memo)
        cells += count * sub_cells
        flops += count * sub_flops
        macros += count * sub_macros
        area += count * sub_area
    memo[name] = (cells, flops, macros, area)
    return memo[name]


# ----------------------------------------------------------------------------
# Netlist hierarchy
# ----------------------------------------------------------------------------
def top_instances(netlist, top, modules):
    """Return [(instance, module)] of the kept submodules of top."""
    text = read_text(netlist)
    match = re.search(r"^module\s+\\?" + re.escape(top) + r"\s*\(.*?^endmodule",
                      text, re.S | re.M)
    if match is None:
        raise ReportError(f"module {top} not found in {netlist}")
    found = []
    for inst in re.finditer(r"^\s+(\\\S+|\w+)\s+(\\\S+|\w+)\s*\(", match.group(0), re.M):
        module = clean_name(inst.group(1))
        if module in modules and module != top:
            found.append((clean_name(inst.group(2)), module))
    return found


# ----------------------------------------------------------------------------
# OpenSTA reports
# ----------------------------------------------------------------------------
def parse_endpoints(path):
    endpoints = []
    for number, line in enumerate(read_text(path).splitlines(), 1):
        fields = line.rsplit(None, 1)
        if len(fields) != 2:
            raise ReportError(f"{path}:{number}: unparsed line")
        try:
            endpoints.append((fields[0], float(fields[1])))
        except ValueError as error:
            raise ReportError(f"{path}:{number}: unparsed slack") from error
    return endpoints


def parse_summary(path):
    text = read_text(path)
    period = re.search(r"^core_clock\s+([0-9.]+)", text, re.M)
    worst = re.search(r"^worst slack(?: max)?\s+(-?[0-9.]+)", text, re.M)
    tns = re.search(r"^tns(?: max)?\s+(-?[0-9.]+)", text, re.M)
    if period is None or worst is None or tns is None:
        raise ReportError(f"clock, worst slack or tns line missing in {path}")
    return float(period.group(1)), float(worst.group(1)), float(tns.group(1))


def parse_paths(path):
    paths = []
    start = end = None
    for line in read_text(path).splitlines():
        field = re.match(r"^(Startpoint|Endpoint): (\S+)", line)
        if field:
            if field.group(1) == "Startpoint":
                start = field.group(2)
            else:
                end = field.group(2)
            continue
        slack = re.match(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)", line)
        if slack:
            if start is None or end is None:
                raise ReportError(f"{path}: slack line without start or end point")
            paths.append((float(slack.group(1)), start, end))
            start = end = None
    if not paths:
        raise ReportError(f"no timed path in {path}")
    return paths


def worst_slack(endpoints, prefix, pattern=None):
    slacks = [s for name, s in endpoints
              if name.startswith(prefix) and (pattern is None or pattern.search(name))]
    return (min(slacks), len(slacks)) if slacks else (None, 0)


def text_slack(value):
    return "no endpoint" if value is None else f"{value:.1f}"


# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
def load_run(spec):
    fields = spec.split(":")
    if len(fields) == 5 and fields[4] == "part":
        fields.pop()
        part = True
    elif len(fields) == 4:
        part = False
    else:
        raise ReportError(f"bad run {spec}")
    build, top, reports, results = fields
    reports = Path(reports)
    results = Path(results)
    run = {"build": build, "top": top, "part": part}
    run["modules"] = parse_stat(reports / "synth_stat.txt")
    run["endpoints"] = parse_endpoints(reports / "sta_endpoints.txt")
    run["period"], run["worst"], run["tns"] = parse_summary(reports / "sta_summary.txt")
    run["paths"] = parse_paths(reports / "sta_worst_paths.txt")
    run["netlist"] = results / "1_2_yosys.v"
    if top not in run["modules"]:
        raise ReportError(f"top {top} has no statistics section in {reports}")
    check_hierarchy(run["modules"], top, reports / "synth_stat.txt")
    return run


def unit_rows(run):
    rows = []
    modules = run["modules"]
    if run["top"] == "lbp_top":
        for inst, module in top_instances(run["netlist"], "lbp_top", modules):
            slack, count = worst_slack(run["endpoints"], inst + "/")
            rows.append((run["build"], inst, module) + totals(modules, module) + (slack, count))
        glue = modules["lbp_top"]
        own = (sum(glue["cells"].values()),
               sum(n for t, n in glue["cells"].items() if FLOP_CELL.search(t)),
               sum(n for t, n in glue["cells"].items() if MACRO_CELL.search(t)),
               glue["area"])
        slacks = [s for name, s in run["endpoints"] if "/" not in name]
        slack = min(slacks) if slacks else None
        rows.append((run["build"], "(top level)", "lbp_top") + own + (slack, len(slacks)))
    else:
        slack = min(s for _, s in run["endpoints"]) if run["endpoints"] else None
        rows.append((run["build"], run["top"], run["top"]) +
                    totals(modules, run["top"]) + (slack, len(run["endpoints"])))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("runs", nargs="+", help="BUILD:TOP:REPORTS_DIR:RESULTS_DIR")
    parser.add_argument("--paths", type=int, default=10, help="worst paths to list")
    args = parser.parse_args()

    try:
        return summarize([load_run(spec) for spec in args.runs], args.paths)
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 1


def summarize(runs, path_count):
    # Units
    print(f"{'Build':6} {'Instance':16} {'Module':18} {'Cells':>9} {'Flops':>8} "
          f"{'Macros':>6} {'Area um2':>10} {'WNS ps':>11} {'Endpoints':>9}")
    whole = {}
    for run in runs:
        for row in unit_rows(run):
            build, inst, module, cells, flops, macros, area, slack, count = row
            mark = "*" if run["part"] else " "
            print(f"{build:6} {inst:15}{mark} {module[:18]:18} {cells:9,d} {flops:8,d} "
                  f"{macros:6d} {area:10.0f} {text_slack(slack):>11} {count:9,d}")
            if run["part"]:
                continue
            total = whole.setdefault(build, [0, 0, 0, 0.0, None])
            total[0] += cells
            total[1] += flops
            total[2] += macros
            total[3] += area
            if slack is not None and (total[4] is None or slack < total[4]):
                total[4] = slack

    if any(run["part"] for run in runs):
        print("* one instance of a submodule, left out of the totals")
    print()
    print(f"{'Build':6} {'Cells':>9} {'Flops':>8} {'Macros':>6} {'Area um2':>10} "
          f"{'WNS ps':>9} {'Clock ps':>8}")
    for build, (cells, flops, macros, area, slack) in whole.items():
        period = {run["period"] for run in runs if run["build"] == build}
        print(f"{build:6} {cells:9,d} {flops:8,d} {macros:6d} {area:10.0f} "
              f"{text_slack(slack):>9} {'/'.join(f'{p:.0f}' for p in period):>8}")

    # Named structures
    print()
    print("Worst setup slack of the pipeline structures (ps)")
    for run in runs:
        for title, whole_pattern, unit_patterns in STRUCTURES:
            if run["top"] == "lbp_top":
                pattern = whole_pattern
            elif run["top"] in unit_patterns:
                pattern = unit_patterns[run["top"]]
            else:
                continue
            slack, count = worst_slack(run["endpoints"], "", re.compile(pattern))
            if count == 0:
                print(f"report: {run['build']} {run['top']}: no endpoint for {title}",
                      file=sys.stderr)
                return 1
            print(f"  {run['build']:6} {run['top']:14} {title:44} {slack:9.1f} "
                  f"({count:,d} endpoints)")

    # Worst paths, one per bus of start and end points
    print()
    print("Worst paths")
    paths = sorted((slack, run["build"], run["top"], start, end)
                   for run in runs for slack, start, end in run["paths"])
    seen = set()
    listed = 0
    for slack, build, top, start, end in paths:
        key = (build, top, re.sub(r"\[\d+\]", "", start), re.sub(r"\[\d+\]", "", end))
        if key in seen:
            continue
        seen.add(key)
        print(f"  {slack:8.1f}  {build:6} {top:14} {start} -> {end}")
        listed += 1
        if listed == path_count:
            break
    return 0


if __name__ == "__main__":
    sys.exit(main())
