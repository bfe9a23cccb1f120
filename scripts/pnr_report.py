#!/usr/bin/env python3
"""Print one row per laid-out unit from the layout flow's reports, and fail unless each unit is
fully routed, free of router DRC violations and without negative slack at either corner, the
release of reset included (recovery as its max path, removal as its min path).

A missing report, a missing section or a line that cannot be parsed is an error.
"""
import json
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CORNERS = ("WC", "BC")
SECTIONS = [(kind, corner, delay) for kind in ("corner", "reset") for corner in CORNERS
            for delay in ("max", "min")]
HEADER = re.compile(r"^(corner|reset) (\S+) (max|min)$")
KINDS = {("corner", "max"): "setup", ("corner", "min"): "hold",
         ("reset", "max"): "recovery", ("reset", "min"): "removal"}
OPEN_NETS = re.compile(r"^unrouted nets (\d+)$")
START = re.compile(r"^Startpoint: (\S+)")
END = re.compile(r"^Endpoint: (\S+)")
PATH_SLACK = re.compile(r"^(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)$")


class ReportError(Exception):
    pass


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return metrics[key]


def read_json(path):
    if not os.path.exists(path):
        raise ReportError(f"{path}: missing")
    with open(path) as handle:
        return json.load(handle)


def read_corners(path):
    """Worst path of each corner and check over the path groups, and the count of open nets."""
    if not os.path.exists(path):
        raise ReportError(f"{path}: missing")
    slack, paths, open_nets, section, start, end = {}, {}, None, None, None, None
    missed = set()
    for number, line in enumerate(open(path), 1):
        text = line.strip()
        match = HEADER.match(text)
        if match:
            section = (match.group(1), match.group(2), match.group(3))
            start = end = None
            continue
        match = OPEN_NETS.match(text)
        if match:
            open_nets = int(match.group(1))
            section = None
            continue
        if section is None:
            if text:
                raise ReportError(f"{path}:{number}: line outside a corner section: {text}")
            continue
        match = START.match(text)
        if match:
            start = match.group(1)
            continue
        match = END.match(text)
        if match:
            end = match.group(1)
            continue
        if "slack (" in text:
            match = PATH_SLACK.match(text)
            if not match or not (start and end):
                raise ReportError(f"{path}:{number}: slack line not understood: {text}")
            value = float(match.group(1))
            # a miss that rounds to zero still counts as one
            if match.group(2) == "VIOLATED" and value >= 0:
                value = -0.0
                missed.add(section)
            if section not in slack or value < slack[section]:
                slack[section] = value
                paths[section] = (start, end, value)
            start = end = None
    for kind, corner, delay in SECTIONS:
        if (kind, corner, delay) not in slack:
            raise ReportError(f"{path}: no {KINDS[(kind, delay)]} path at {corner}")
    if open_nets is None:
        raise ReportError(f"{path}: no count of unrouted nets")
    return slack, paths, open_nets, missed


def unit_row(unit):
    name = f"enna_ec_{unit}"
    logs = os.path.join(ROOT, "build", "pnr", unit, "logs", "asap7", name, "base")
    reports = os.path.join(ROOT, "build", "pnr", unit, "reports", "asap7", name, "base")
    final_path = os.path.join(logs, "6_report.json")
    route_path = os.path.join(logs, "5_2_route.json")
    final = read_json(final_path)
    route = read_json(route_path)
    slack, paths, open_nets, missed = read_corners(os.path.join(reports, "6_corners.rpt"))
    row = {
        "cells": int(metric(final, "finish__design__instance__count", final_path)),
        "macros": int(metric(final, "finish__design__instance__count__macros", final_path)),
        "area": float(metric(final, "finish__design__instance__area", final_path)),
        "util": 100.0 * float(metric(final, "finish__design__instance__utilization", final_path)),
        "drc": int(metric(route, "detailedroute__route__drc_errors", route_path)),
        "open": open_nets,
    }
    return row, slack, paths, missed


def main():
    units = sys.argv[1:] or sorted(os.listdir(os.path.join(ROOT, "build", "pnr")))
    columns = ["unit", "cells", "macros", "area um2", "util %"]
    columns += [f"{KINDS[(kind, delay)][:5]} {corner}" for kind, corner, delay in SECTIONS]
    columns += ["DRC", "unrouted"]
    print(("{:<10}" + "{:>9}" * (len(columns) - 1)).format(*columns))
    failures = []
    for unit in units:
        try:
            row, slack, paths, missed = unit_row(unit)
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            print(f"{unit:<10} no result: {error}")
            failures.append(unit)
            continue
        figures = [row["cells"], row["macros"], f"{row['area']:.0f}", f"{row['util']:.1f}"]
        figures += [f"{slack[section]:.1f}" for section in SECTIONS]
        figures += [row["drc"], row["open"]]
        print(("{:<10}" + "{:>9}" * len(figures)).format(unit, *figures))
        bad = row["drc"] > 0 or row["open"] > 0
        for kind, corner, delay in SECTIONS:
            if slack[(kind, corner, delay)] < 0 or (kind, corner, delay) in missed:
                bad = True
                start, end, value = paths[(kind, corner, delay)]
                print(f"{'':<10} {KINDS[(kind, delay)]} at {corner}: {start} -> {end}, slack {value:.1f} ps")
        if bad:
            failures.append(unit)
    if failures:
        print("failed: " + " ".join(failures))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
