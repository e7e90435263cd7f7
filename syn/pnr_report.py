#!/usr/bin/env python3
"""Layout figures of one make pnr run, checked against the sign-off rules."""

import argparse
import re
import sys
from pathlib import Path

FIGURE_LINES = {
    "cells": re.compile(r"^cells (\d+)$"),
    "physical": re.compile(r"^physical (\d+)$"),
    "macros": re.compile(r"^macros (\d+)$"),
    "die": re.compile(r"^die (\d+\.\d) (\d+\.\d)$"),
    "core_area": re.compile(r"^core_area (\d+\.\d)$"),
    "cell_area": re.compile(r"^cell_area (\d+\.\d)$"),
    "macro_area": re.compile(r"^macro_area (\d+\.\d)$"),
    "utilization": re.compile(r"^utilization (\d+\.\d)$"),
    "nets": re.compile(r"^nets (\d+) routed (\d+)$"),
    "clock_latency": re.compile(r"^clock_latency (-?\d+\.\d)$"),
    "retimed_latency": re.compile(r"^retimed_latency (-?\d+\.\d)$"),
}
IO_LATENCY = re.compile(r"^io_latency (-?\d+\.\d)$")
CORNER_LINE = re.compile(r"^corner (\S+) setup (-?\d+\.\d) hold (-?\d+\.\d)$")
# Hold again with the smaller of the clock tree step's and the routed latency
# on the inputs from outside the unit (the seams to other blocks take none)
RETIMED_LINE = re.compile(r"^retimed_corner (\S+) hold (-?\d+\.\d)$")

# The router's violation report: one header per violation and its details
DRC_HEAD = re.compile(r"^violation type: ")
DRC_DETAIL = re.compile(r"^\s+(srcs:|bbox = |congestion )")
ROUTE_COUNT = re.compile(r"Number of violations = (\d+)")

# The flow's own final report: worst setup slack, and the hold slack of the
# worst min-delay path, both over every corner
FINISH_SLACK = re.compile(r"^worst slack max (-?\d+(?:\.\d+)?)$")
FINISH_SECTION = re.compile(r"^finish (.+)$")
PATH_SLACK = re.compile(r"^(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def read_figures(path, corners):
    figures = {}
    slack = {}
    retimed = {}
    for line in read_lines(path):
        match = CORNER_LINE.match(line)
        if match:
            slack[match.group(1)] = (float(match.group(2)), float(match.group(3)))
            continue
        match = RETIMED_LINE.match(line)
        if match:
            retimed[match.group(1)] = float(match.group(2))
            continue
        for key, pattern in FIGURE_LINES.items():
            match = pattern.match(line)
            if match:
                figures[key] = match.groups()
                break
        else:
            raise ReportError(f"{path.name}: unparsed line: {line!r}")
    missing = [key for key in FIGURE_LINES if key not in figures]
    missing += [f"corner {corner}" for corner in corners if corner not in slack]
    missing += [f"retimed_corner {corner}" for corner in corners if corner not in retimed]
    if missing:
        raise ReportError(f"{path.name}: missing {', '.join(missing)}")
    return figures, slack, retimed


def read_io_latency(path):
    lines = read_lines(path)
    match = IO_LATENCY.match(lines[0]) if len(lines) == 1 else None
    if not match:
        raise ReportError(f"{path.name}: expected one line 'io_latency <ps>'")
    return float(match.group(1))


def read_drc(path):
    count = 0
    for line in read_lines(path):
        if DRC_HEAD.match(line):
            count += 1
        elif line.strip() and not DRC_DETAIL.match(line):
            raise ReportError(f"{path.name}: unparsed line: {line!r}")
    return count


def read_route_log(path):
    counts = [int(match.group(1)) for line in read_lines(path) for match in [ROUTE_COUNT.search(line)] if match]
    if not counts:
        raise ReportError(f"{path.name}: no violation count from the detailed router")
    return counts[-1]


def read_finish(path):
    worst = {}
    section = None
    for line in read_lines(path):
        text = line.strip()
        match = FINISH_SECTION.match(text)
        if match:
            section = match.group(1)
            continue
        match = FINISH_SLACK.match(text)
        if match and section == "report_worst_slack":
            worst["max"] = float(match.group(1))
            continue
        match = PATH_SLACK.match(text)
        if match and section == "report_checks -path_delay min" and "min" not in worst:
            worst["min"] = float(match.group(1))
    if set(worst) != {"max", "min"}:
        raise ReportError(f"{path.name}: missing the worst setup slack or the worst hold path")
    return worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, help="flow work folder")
    parser.add_argument("--design", required=True)
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--corners", default="WC BC")
    args = parser.parse_args()

    work = Path(args.work)
    reports = work / "reports" / args.platform / args.design / args.variant
    logs = work / "logs" / args.platform / args.design / args.variant
    corners = args.corners.split()

    try:
        figures, slack, retimed = read_figures(reports / "6_rl_figures.rpt", corners)
        drc = read_drc(reports / "5_route_drc.rpt")
        drc_log = read_route_log(logs / "5_2_route.log")
        finish = read_finish(reports / "6_finish.rpt")
        io_latency = read_io_latency(reports / "4_rl_io_latency.rpt")
    except ReportError as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return 2

    if drc != drc_log:
        print(f"pnr_report: the violation report lists {drc} and the router log counts {drc_log}", file=sys.stderr)
        return 2
    for check, index in (("max", 0), ("min", 1)):
        worst = min(slack[corner][index] for corner in corners)
        if abs(worst - finish[check]) > 0.5:
            print(f"pnr_report: worst {check} slack {worst} over the corners, {finish[check]} in the final report",
                  file=sys.stderr)
            return 2

    clock_latency = float(figures["clock_latency"][0])
    retimed_latency = float(figures["retimed_latency"][0])
    if abs(retimed_latency - min(io_latency, clock_latency)) > 0.1:
        print(f"pnr_report: hold was timed again with {retimed_latency} ps of unit input latency, "
              f"expected the smaller of {io_latency} and {clock_latency} ps", file=sys.stderr)
        return 2
    nets, routed = (int(value) for value in figures["nets"])
    width, height = figures["die"]
    rows = [
        ("Standard cells", f"{int(figures['cells'][0]):,}"),
        ("Physical cells (tap, fill)", f"{int(figures['physical'][0]):,}"),
        ("Macros", figures["macros"][0]),
        ("Die (um)", f"{width} x {height}"),
        ("Core area (um2)", f"{float(figures['core_area'][0]):,.1f}"),
        ("Cell and macro area (um2)",
         f"{float(figures['cell_area'][0]):,.1f} and {float(figures['macro_area'][0]):,.1f}"),
        ("Utilization (%)", figures["utilization"][0]),
        ("Signal nets routed", f"{routed:,} of {nets:,}"),
        ("Router DRC violations", str(drc)),
        ("Unit input clock latency (ps)", f"{io_latency:.1f} of {clock_latency:.1f} in the routed tree"),
    ]
    for corner in corners:
        rows.append((f"Worst setup slack {corner} (ps)", f"{slack[corner][0]:+.1f}"))
        rows.append((f"Worst hold slack {corner} (ps)", f"{slack[corner][1]:+.1f}"))
    rows.append(("Unit input clock latency re-timed (ps)", f"{retimed_latency:.1f}"))
    for corner in corners:
        rows.append((f"Re-timed hold slack {corner} (ps)", f"{retimed[corner]:+.1f}"))
    print(f"Layout of {args.design}")
    for name, value in rows:
        print(f"  {name:<38} {value}")

    misses = []
    if routed != nets:
        misses.append(f"{nets - routed} nets without wires")
    if drc:
        misses.append(f"{drc} router DRC violations")
    for corner in corners:
        if slack[corner][0] < 0:
            misses.append(f"negative setup slack at {corner}")
        if slack[corner][1] < 0:
            misses.append(f"negative hold slack at {corner}")
        if retimed[corner] < 0:
            misses.append(f"negative hold slack at {corner} with {retimed_latency} ps of input latency")
    if misses:
        print("pnr_report: " + ", ".join(misses), file=sys.stderr)
        return 1
    print("  Every net routed, no DRC violation, no negative slack, also with the routed input latency")
    return 0


if __name__ == "__main__":
    sys.exit(main())
