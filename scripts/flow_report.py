#!/usr/bin/env python3
"""Reads the stock flow's reports for one design and checks cell count, slack and routing."""
import argparse
import glob
import json
import os
import re
import sys


def fail(message):
    print(f"flow report: {message}")
    sys.exit(1)


def only_file(work, pattern):
    found = sorted(glob.glob(os.path.join(work, pattern)))
    if len(found) != 1:
        fail(f"expected one {pattern} under {work}, found {len(found)}")
    return found[0]


def sections(path):
    text = open(path).read()
    parts = re.split(r"^=+\n(.*)\n-+\n", text, flags=re.M)
    return {parts[i].strip(): parts[i + 1] for i in range(1, len(parts) - 1, 2)}


def section(table, path, title):
    for name, body in table.items():
        if name.endswith(title):
            return body
    fail(f"section '{title}' missing from {path}")


def number(pattern, text, what):
    match = re.search(pattern, text, flags=re.M)
    if not match:
        fail(f"no {what} found")
    return float(match.group(1))


def cell_count(path):
    text = open(path).read()
    if "=== design hierarchy ===" in text:
        text = text.split("=== design hierarchy ===", 1)[1]
    counts = re.findall(r"^\s+(\d+)\s+[\d.E+]+\s+(?:cells|\S+)$", text, flags=re.M)
    if not counts:
        fail(f"no cell count in {path}")
    return int(counts[0])


def cell_types(path):
    text = open(path).read()
    if "=== design hierarchy ===" in text:
        text = text.split("=== design hierarchy ===", 1)[1]
    types = {}
    for count, name in re.findall(r"^\s+(\d+)\s+\S+\s+(\S+)$", text, flags=re.M):
        if name not in ("cells", "wires", "ports") and not name.endswith("bits"):
            types.setdefault(name, int(count))
    return types


def unit_summary(stat, name, models, units):
    cells = cell_count(stat)
    types = cell_types(stat)
    flops = sum(count for cell, count in types.items() if cell.startswith("DFF"))
    macros = {cell: count for cell, count in types.items() if cell.startswith("fakeram")}
    parts = {}
    for unit in units:
        path = os.path.join(models, f"{unit}.json")
        if not os.path.isfile(path):
            fail(f"no summary of unit {unit} in {models}")
        child = json.load(open(path))
        count = types.get(child["top"])
        if not count:
            fail(f"no instance of {child['top']} in {stat}")
        cells += count * (child["cells"] - 1)
        flops += count * child["flops"]
        for cell, number in child["macros"].items():
            macros[cell] = macros.get(cell, 0) + count * number
        parts[unit] = {"top": child["top"], "instances": count, "cells": child["cells"],
                       "flops": child["flops"]}
    top = re.search(r"^=== (\S+) ===", open(stat).read(), flags=re.M)
    summary = {"top": top.group(1) if top else name, "cells": cells, "flops": flops,
               "macros": macros, "units": parts}
    with open(os.path.join(models, f"{name}.json"), "w") as file:
        json.dump(summary, file, indent=1)
    return summary


def path_slack(table, path, title, corner):
    body = section(table, path, title)
    found = re.search(r"^Corner: (\S+)", body, flags=re.M)
    if not found or (corner and found.group(1) != corner):
        fail(f"'{title}' in {path} is not timed at corner {corner}")
    return number(r"^\s*(-?\d+\.\d+)\s+slack \((?:MET|VIOLATED)\)", body, f"slack in '{title}'")


def path_ends(table, path, title):
    body = section(table, path, title)
    start = re.search(r"^Startpoint: (\S+)", body, flags=re.M)
    end = re.search(r"^Endpoint: (\S+)", body, flags=re.M)
    if not start or not end:
        fail(f"no start or end point in '{title}' of {path}")
    return start.group(1), end.group(1)


parser = argparse.ArgumentParser()
parser.add_argument("--stage", choices=["synth", "finish"], required=True)
parser.add_argument("--slow-corner", default="WC")
parser.add_argument("--corners", default="WC BC", help="corners that the finish report must hold")
parser.add_argument("--models", help="folder of the unit timing models and summaries")
parser.add_argument("--name", help="design name of the summary written to --models")
parser.add_argument("--units", default="", help="units whose models stand for black boxes")
parser.add_argument("work")
args = parser.parse_args()

stat = only_file(args.work, "reports/*/*/*/synth_stat.txt")
cells = cell_count(stat)
if args.models:
    summary = unit_summary(stat, args.name, args.models, args.units.split())
    for unit, part in summary["units"].items():
        print(f"  {unit:<12} {part['instances']} x {part['cells']} cells, "
              f"{part['flops']} flip-flops")
    if summary["units"]:
        macros = ", ".join(f"{count} {cell}" for cell, count in sorted(summary["macros"].items()))
        print(f"  with units {summary['cells']} cells, {summary['flops']} flip-flops, "
              f"RAM macros {macros or 'none'}")
        cells = summary["cells"]

if args.stage == "synth":
    report = only_file(args.work, "reports/*/*/*/1_Post_synthesis.rpt")
    table = sections(report)
    worst = number(r"worst slack max (-?\d+\.\d+)", section(table, report, "report_worst_slack"),
                   "worst setup slack")
    setup = path_slack(table, report, "report_checks -path_delay max", args.slow_corner)
    start, end = path_ends(table, report, "report_checks -path_delay max")
    line = (f"synth: {cells} cells, worst setup slack {worst:.1f} ps "
            f"(critical path {setup:.1f} ps at {args.slow_corner}, {start} to {end})")
    reset = section(table, report, "worst reset path")
    if re.search(r"^No paths found", reset, flags=re.M):
        line += ", no reset path"
    else:
        slack = path_slack(table, report, "worst reset path", args.slow_corner)
        line += f", reset path {slack:.1f} ps to {path_ends(table, report, 'worst reset path')[1]}"
    hold = 0.0
    if args.units.split():
        # a design timed against unit models also checks hold at the fast corner
        hold = number(r"^hold (-?\d+\.\d+) ps$", section(table, report, "BC worst hold slack"),
                      "worst hold slack at BC")
        path = path_slack(table, report, "BC report_checks -path_delay min", "BC")
        if abs(path - hold) > 0.1:
            fail(f"worst hold path at BC ({path:.1f} ps) is not the worst slack ({hold:.1f} ps)")
        start, end = path_ends(table, report, "BC report_checks -path_delay min")
        line += f", worst hold slack {hold:.1f} ps at BC ({start} to {end})"
    print(line)
    sys.exit(1 if min(worst, setup, hold) < 0 else 0)

report = only_file(args.work, "reports/*/*/*/6_finish.rpt")
table = sections(report)
worst = number(r"worst slack max (-?\d+\.\d+)", section(table, report, "report_worst_slack"),
               "worst setup slack")
hold_count = number(r"hold violation count (\d+)", section(table, report, "hold_violation_count"),
                    "hold violation count")

# worst slack per corner, from syn/finish.tcl
corners = only_file(args.work, "reports/*/*/*/6_corners.rpt")
table = sections(corners)
slacks = {}
for corner in args.corners.split():
    body = section(table, corners, f"{corner} worst slack")
    for line in body.strip().splitlines():
        match = re.fullmatch(r"(setup|hold) (-?\d+\.\d+) ps", line.strip())
        if not match:
            fail(f"cannot read '{line}' in '{corner} worst slack' of {corners}")
        slacks[corner, match.group(1)] = float(match.group(2))
    for check, delay in (("setup", "max"), ("hold", "min")):
        if (corner, check) not in slacks:
            fail(f"no {check} slack at {corner} in {corners}")
        path = path_slack(table, corners, f"{corner} report_checks -path_delay {delay}", corner)
        if abs(path - slacks[corner, check]) > 0.1:
            fail(f"worst {check} path at {corner} ({path:.1f} ps) is not the worst slack "
                 f"({slacks[corner, check]:.1f} ps)")
unrouted = int(number(r"^unrouted nets (\d+)$", section(table, corners, "unrouted nets"),
                      "unrouted net count"))

# the detailed router's last iteration and its DRC report must agree
route_log = only_file(args.work, "logs/*/*/*/5_2_route.log")
passes = re.findall(r"Number of violations = (\d+)\.", open(route_log).read())
if not passes:
    fail(f"no violation count in {route_log}")
drc = only_file(args.work, "reports/*/*/*/5_route_drc.rpt")
violations = len(re.findall(r"^violation type", open(drc).read(), flags=re.M))
if violations != int(passes[-1]):
    fail(f"{drc} lists {violations} violations, {route_log} ends with {passes[-1]}")

figures = ", ".join(f"{check} {slacks[corner, check]:.1f} ps at {corner}"
                    for check in ("setup", "hold") for corner in args.corners.split())
print(f"finish: {cells} cells after synthesis, worst {figures}, {unrouted} unrouted nets, "
      f"{violations} router DRC violations")
sys.exit(1 if min(worst, *slacks.values()) < 0 or hold_count or unrouted or violations else 0)
