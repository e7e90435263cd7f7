#!/usr/bin/env python3
"""Cell count, macro count and worst setup slack of each unit after synthesis,
the failing endpoints, and the cells and flops of every kept module."""

import argparse
import fnmatch
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

MACRO_PATTERN = re.compile(r"^fake(ram|regfile)")
FLOP_PATTERN = re.compile(r"^(ASYNC_)?(DFF|SDF|DHL|DLL)")

# Paths are grouped by the top-level instance that holds their endpoint. Output
# ports get a group of their own because the unit driving them is not part of
# the endpoint name.
STA_SCRIPT = r"""
suppress_msg 1212
source {vars}
foreach lib $env(WC_LIB_FILES) {{
  read_liberty $lib
}}
read_verilog {netlist}
link_design {design}
read_sdc {sdc}

proc report_group {{name pins}} {{
  puts "@group $name [llength $pins]"
  if {{[llength $pins] > 0}} {{
    report_checks -path_delay max -to $pins -fields {{fanout}} -digits 1
  }}
}}

# Units
puts "@units"
foreach cell [get_cells *] {{
  if {{[get_property $cell is_hierarchical]}} {{
    puts "[get_full_name $cell] [get_property $cell ref_name]"
  }}
}}

# Endpoints by unit
array set group_pins {{}}
foreach pin [all_registers -data_pins] {{
  set cell [get_full_name [get_cells -of_objects $pin]]
  set cut [string first / $cell]
  if {{$cut < 0}} {{
    lappend group_pins({design}) $pin
  }} else {{
    lappend group_pins([string range $cell 0 [expr {{$cut - 1}}]]) $pin
  }}
}}
foreach name [lsort [array names group_pins]] {{
  report_group $name $group_pins($name)
}}
report_group @outputs [all_outputs]

# Every failing endpoint with the start of its worst path
puts "@failing"
report_checks -path_delay max -slack_max 0 -group_path_count 10000000 \
  -endpoint_path_count 1 -format summary -digits 1

# Whole design
puts "@design"
report_tns -digits 1
report_worst_slack -max -digits 1
puts "@end"
"""

UNIT_LINE = re.compile(r"^(\S+) (\S+)$")
FAIL_LINE = re.compile(r"^(\S+) \((\S+)\) (\S+) \((\S+)\)\s+(-?\d+(?:\.\d+)?)$")
FAIL_HEAD = re.compile(r"^(Startpoint\s+Endpoint\s+Slack|No paths found\.)$")
FAIL_SKIP = re.compile(r"^-*$")
SLACK_LINE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)")
PATH_CELL = re.compile(r"^\s+(?:(\d+)\s+)?-?\d+(?:\.\d+)?\s+-?\d+(?:\.\d+)?\s+[v^]\s+(\S+)\s+\((\S+)\)$")
STAT_MODULE = re.compile(r"^=== (.+) ===$")
STAT_CELLS = re.compile(r"^\s+(\d+)\s+\S+\s+cells$")
STAT_CELL_TYPE = re.compile(r"^\s+(\d+)\s+\S+\s+(\S+)$")
STAT_SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s+(\S+)$")
STAT_HIER_TOP = re.compile(r"^\s+(\d+)\s+\S+\s+(\S+)$")


class ReportError(Exception):
    pass


def unescape(name):
    return name.replace("\\", "")


def require(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"missing report: {path}")
    return path


def run_sta(sta, flow_home, design, results, reports, objects):
    script = objects / "rl_timing.tcl"
    script.write_text(
        STA_SCRIPT.format(
            vars=require(objects / "vars.tcl"),
            netlist=require(results / "1_2_yosys.v"),
            sdc=require(results / "1_synth.sdc"),
            design=design,
        )
    )
    timing = reports / "rl_timing.rpt"
    env = dict(os.environ, FLOW_HOME=str(flow_home))
    with timing.open("w") as out:
        status = subprocess.run(
            [sta, "-no_init", "-no_splash", "-exit", str(script)],
            stdout=out,
            stderr=subprocess.STDOUT,
            env=env,
            check=False,
        )
    if status.returncode != 0:
        raise ReportError(f"{sta} failed with status {status.returncode}, see {timing}")


def parse_stat(path, design):
    """Per-module local cells, macros and submodules from the Yosys statistics."""
    modules = {}
    current = None
    in_hierarchy = False
    hierarchy_total = None
    for line in require(path).read_text().splitlines():
        match = STAT_MODULE.match(line)
        if match:
            name = unescape(match.group(1))
            in_hierarchy = name == "design hierarchy"
            current = None if in_hierarchy else modules.setdefault(
                name, {"cells": 0, "types": {}, "children": {}, "complete": False})
            if current is not None:
                current["order"] = len(modules)
            continue
        if in_hierarchy:
            match = STAT_HIER_TOP.match(line)
            if match and unescape(match.group(2)) == design and hierarchy_total is None:
                hierarchy_total = int(match.group(1))
            continue
        if current is None:
            continue
        if line.strip().startswith("Chip area for module"):
            current["complete"] = True
            continue
        match = STAT_CELLS.match(line)
        if match:
            current["cells"] = int(match.group(1))
            continue
        match = STAT_SUBMODULE.match(line)
        if match:
            current["children"][unescape(match.group(2))] = int(match.group(1))
            continue
        match = STAT_CELL_TYPE.match(line)
        if match:
            current["types"][match.group(2)] = int(match.group(1))

    if design not in modules:
        raise ReportError(f"{path}: no statistics for {design}")
    # A module without cells of its own has no cell line, only its area
    for name, module in modules.items():
        if not module["complete"]:
            raise ReportError(f"{path}: statistics of {name} are cut short")
        module["children"] = {
            child: count for child, count in module["children"].items() if child in modules
        }

    for module in modules.values():
        module["macros"] = sum(
            n for cell, n in module["types"].items() if MACRO_PATTERN.match(cell))
        module["flops"] = sum(
            n for cell, n in module["types"].items() if FLOP_PATTERN.match(cell))

    totals = {}

    def total(name):
        if name not in totals:
            module = modules[name]
            cells = module["cells"]
            macros = module["macros"]
            flops = module["flops"]
            for child, count in module["children"].items():
                child_cells, child_macros, child_flops = total(child)
                cells += count * child_cells
                macros += count * child_macros
                flops += count * child_flops
            totals[name] = (cells, macros, flops)
        return totals[name]

    # A module with submodules must add up to the Yosys hierarchy total
    cells, _, _ = total(design)
    if modules[design]["children"] and hierarchy_total is None:
        raise ReportError(f"{path}: no design hierarchy section")
    if hierarchy_total is not None and hierarchy_total != cells:
        raise ReportError(f"{path}: cells add up to {cells}, hierarchy says {hierarchy_total}")
    return total, modules


def unit_of(instance):
    """Unit of a top-level instance. A wrapper without logic of its own (a tile,
    the crossbar, a bank) is flattened, and its kept children then show up as
    top-level instances named after their path, for example
    g_tile[0].u_l1.u_core. The unit is the path up to the first instance that
    is not a generate block, here g_tile[0].u_l1."""
    parts = []
    for part in instance.split("."):
        parts.append(part)
        if not part.endswith("]"):
            break
    return ".".join(parts)


def module_rows(modules, total, design):
    """Kept modules below the design in depth-first order, with their own and total figures."""
    rows = []

    def visit(name, depth, count):
        module = modules[name]
        rows.append((name, depth, count, module["cells"], module["flops"], module["macros"],
                     total(name)))
        children = sorted(module["children"].items(), key=lambda item: modules[item[0]]["order"])
        for child, child_count in children:
            visit(child, depth + 1, child_count)

    visit(design, 0, 1)
    return rows


def parse_timing(path, design):
    units = {}
    groups = {}
    section = None
    group = None
    complete = False
    design_lines = []
    failing = []
    failing_seen = False
    for line in require(path).read_text().splitlines():
        if line == "@units":
            section = "units"
            continue
        if line.startswith("@group "):
            _, name, pins = line.split()
            section = "group"
            group = groups.setdefault(name, {
                "pins": int(pins), "slack": None, "start": None, "end": None, "path": [],
                "unconstrained": False})
            continue
        if line == "@failing":
            section = "failing"
            continue
        if line == "@design":
            section = "design"
            continue
        if line == "@end":
            complete = True
            break
        if section == "units":
            match = UNIT_LINE.match(line)
            if match:
                units[match.group(1)] = unescape(match.group(2))
        elif section == "group":
            if line == "No paths found.":
                group["unconstrained"] = True
            elif line.startswith("Startpoint: "):
                group["start"] = line.split()[1]
            elif line.startswith("Endpoint: "):
                group["end"] = line.split()[1]
            else:
                match = SLACK_LINE.match(line)
                if match:
                    group["slack"] = float(match.group(1))
                    continue
                match = PATH_CELL.match(line)
                if match:
                    group["path"].append((match.group(2), int(match.group(1) or 0)))
        elif section == "failing":
            match = FAIL_LINE.match(line)
            if match:
                failing.append((match.group(1), match.group(3), float(match.group(5))))
            elif FAIL_HEAD.match(line.strip()):
                failing_seen = True
            elif not FAIL_SKIP.match(line.strip()):
                raise ReportError(f"{path}: cannot read failing path line: {line}")
        elif section == "design":
            design_lines.append(line)

    if not complete:
        raise ReportError(f"{path}: timing report is incomplete")
    for name, group in groups.items():
        if group["unconstrained"]:
            continue
        if group["pins"] > 0 and (group["slack"] is None or group["end"] is None):
            raise ReportError(f"{path}: no worst path for {name}")
    tns = worst = None
    for line in design_lines:
        if line.startswith("tns "):
            tns = float(line.split()[-1])
        elif line.startswith("worst slack "):
            worst = float(line.split()[-1])
    if tns is None or worst is None:
        raise ReportError(f"{path}: no total negative or worst slack for {design}")
    if not failing_seen:
        raise ReportError(f"{path}: no failing path section")
    failing = [row for row in failing if row[2] < 0]
    if worst < 0 and not failing:
        raise ReportError(f"{path}: worst slack {worst} but no failing path listed")
    return units, groups, tns, worst, failing


def path_summary(group, design):
    """Logic depth and the units a worst path passes through."""
    depth = 0
    fanout = 0
    crossed = []
    for pin, pin_fanout in group["path"]:
        fanout = max(fanout, pin_fanout)
        if "/" not in pin:
            continue
        cell = pin.rsplit("/", 1)[0]
        if cell not in (group["start"], group["end"]):
            depth += 1
        unit = cell.split("/", 1)[0] if "/" in cell else design
        if not crossed or crossed[-1] != unit:
            crossed.append(unit)
    return depth, fanout, " > ".join(crossed) if crossed else "-"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, type=Path, help="ORFS WORK_HOME of the run")
    parser.add_argument("--design", required=True, help="DESIGN_NAME of the run")
    parser.add_argument("--nickname", help="DESIGN_NICKNAME, if it differs from the design")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--flow-home", type=Path, default=os.environ.get("FLOW_HOME"))
    parser.add_argument("--sta", default="sta", help="OpenSTA executable")
    parser.add_argument("--no-sta", action="store_true", help="read an existing timing report")
    parser.add_argument("--expect", nargs="*", default=[], metavar="PATTERN",
                        help="unit instances that must have survived synthesis")
    args = parser.parse_args()

    nickname = args.nickname or args.design
    tail = Path(args.platform) / nickname / args.variant
    results = args.work / "results" / tail
    reports = args.work / "reports" / tail
    objects = args.work / "objects" / tail

    try:
        if not args.no_sta:
            if args.flow_home is None:
                raise ReportError("FLOW_HOME is not set")
            sta = shutil.which(args.sta)
            if sta is None:
                raise ReportError(f"{args.sta} not found")
            run_sta(sta, args.flow_home, args.design, results, reports, objects)
        total, modules = parse_stat(reports / "synth_stat.txt", args.design)
        units, groups, tns, worst, failing = parse_timing(reports / "rl_timing.rpt", args.design)
        members = {}
        for instance in sorted(units):
            members.setdefault(unit_of(instance), []).append(instance)
        for pattern in args.expect:
            if not fnmatch.filter(members, pattern):
                raise ReportError(f"no unit instance matches {pattern}")
    except ReportError as error:
        print(f"report.py: {error}", file=sys.stderr)
        return 1

    # A unit's worst path is the worst of its instances' groups
    rows = []
    for unit, instances in members.items():
        cells = macros = 0
        worst_group = None
        for instance in instances:
            try:
                unit_cells, unit_macros, _ = total(units[instance])
            except KeyError:
                print(f"report.py: no statistics for module {units[instance]} of {instance}",
                      file=sys.stderr)
                return 1
            cells += unit_cells
            macros += unit_macros
            group = groups.get(instance)
            if group is not None and group["slack"] is not None and (
                    worst_group is None or group["slack"] < worst_group["slack"]):
                worst_group = group
        rows.append((unit, cells, macros, worst_group))
    cells, macros, _ = total(args.design)
    rows.append((args.design, cells, macros, {"slack": worst, "end": "(whole design)"}))

    header = f"{'Unit':<34} {'Cells':>9} {'Macros':>6} {'Slack/ps':>9}  Worst endpoint"
    print(header)
    print("-" * len(header))
    for name, cells, macros, group in rows:
        slack = "-" if group is None or group["slack"] is None else f"{group['slack']:.1f}"
        end = "-" if group is None or group["end"] is None else group["end"]
        print(f"{name:<34} {cells:>9} {macros:>6} {slack:>9}  {end}")
    for name in (args.design, "@outputs"):
        group = groups.get(name)
        if group is not None and group["slack"] is not None:
            label = "top-level registers" if name == args.design else "output ports"
            print(f"{label:<34} {'':>9} {'':>6} {group['slack']:>9.1f}  {group['end']}")
    print(f"\nTotal negative slack {tns:.1f} ps")

    print(f"\nWorst path of each group (full paths in {reports / 'rl_timing.rpt'})")
    for name, group in sorted(groups.items()):
        if group["slack"] is None:
            continue
        depth, fanout, crossed = path_summary(group, args.design)
        name = "output ports" if name == "@outputs" else name
        print(f"{name}: slack {group['slack']:.1f} ps, {depth} cells, "
              f"largest fanout {fanout}, through {crossed}")
        print(f"  from {group['start']}")
        print(f"  to   {group['end']}")

    print(f"\nFailing endpoints: {len(failing)}")
    for start, end, slack in sorted(failing, key=lambda row: row[2]):
        print(f"  {slack:9.1f}  {start} -> {end}")

    # Local figures exclude submodules, totals include every copy of them
    design_cells = total(args.design)[0]
    print("\nKept modules (local cells and flops, then totals with submodules)")
    header = (f"{'Module':<60} {'Copies':>6} {'Cells':>8} {'Flops':>7} {'Macros':>6} "
              f"{'Total':>9} {'Flops':>7} {'Share':>6}")
    print(header)
    print("-" * len(header))
    for name, depth, count, cells, flops, macros, (all_cells, _, all_flops) in module_rows(
            modules, total, args.design):
        label = "  " * depth + name
        share = 100.0 * all_cells / design_cells if design_cells else 0.0
        print(f"{label:<60} {count:>6} {cells:>8} {flops:>7} {macros:>6} "
              f"{all_cells:>9} {all_flops:>7} {share:>5.1f}%")
    return 0


if __name__ == "__main__":
    sys.exit(main())
