#!/usr/bin/env python3
"""Collect the routed figures of every unit and fail on a missed target or a missing report."""

import json
import pathlib
import sys

CORNERS = ("WC", "BC")
UNIT_KEYS = [f"{check}_{corner}" for corner in CORNERS for check in ("setup", "hold")] + [
    "cells", "area", "nets", "unrouted"]
ROUTE_KEYS = ["detailedroute__route__drc_errors", "detailedroute__antenna__violating__nets"]
FINISH_SECTIONS = ["finish report_worst_slack", "finish setup_violation_count",
                   "finish hold_violation_count", "finish max_slew_violation_count",
                   "finish max_cap_violation_count"]


def read_unit(work, unit):
    problems = []
    logs = work / "logs" / "asap7" / "fg_top" / unit
    reports = work / "reports" / "asap7" / "fg_top" / unit
    figures = {}

    # Router's own counts
    route = logs / "5_2_route.json"
    if not route.exists():
        return None, [f"{unit}: {route} is missing"]
    metrics = json.loads(route.read_text())
    for key in ROUTE_KEYS:
        if key not in metrics:
            problems.append(f"{unit}: {route.name} has no {key}")
        else:
            figures[key] = int(metrics[key])

    # Final report of the flow
    finish = reports / "6_finish.rpt"
    if not finish.exists():
        problems.append(f"{unit}: {finish} is missing")
    else:
        text = finish.read_text()
        for section in FINISH_SECTIONS:
            if section not in text:
                problems.append(f"{unit}: {finish.name} has no section '{section}'")
        for name in ("max slew violation count", "max cap violation count"):
            for line in text.splitlines():
                if line.startswith(name):
                    figures[name] = int(line.split()[-1])

    # Per-corner timing, size and wiring
    summary = reports / "6_unit.rpt"
    if not summary.exists():
        problems.append(f"{unit}: {summary} is missing")
        return figures, problems
    values = {}
    for line in summary.read_text().splitlines():
        words = line.split()
        if len(words) >= 2:
            values[words[0]] = words[1:]
    for key in UNIT_KEYS:
        if key not in values:
            problems.append(f"{unit}: {summary.name} has no line '{key}'")
            continue
        try:
            figures[key] = float(values[key][0])
        except ValueError:
            problems.append(f"{unit}: {summary.name} line '{key}' is not a number")
        if key.startswith(("setup", "hold")) and len(values[key]) > 1:
            figures[key + "_end"] = values[key][1]
    return figures, problems


def misses(unit, figures):
    found = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = figures.get(f"{check}_{corner}")
            if slack is not None and slack < 0:
                found.append(f"{unit}: {check} slack {slack:.1f} ps at {corner} "
                             f"({figures.get(f'{check}_{corner}_end')})")
    for key, label in (("unrouted", "unrouted nets"),
                       ("detailedroute__route__drc_errors", "router DRC violations"),
                       ("detailedroute__antenna__violating__nets", "antenna nets"),
                       ("max slew violation count", "slew violations"),
                       ("max cap violation count", "capacitance violations")):
        if figures.get(key, 0) > 0:
            found.append(f"{unit}: {int(figures[key])} {label}")
    return found


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: check_layout.py WORK_DIR UNIT...")
    work = pathlib.Path(sys.argv[1])
    problems, failures = [], []
    rows = []
    for unit in sys.argv[2:]:
        figures, unit_problems = read_unit(work, unit)
        problems += unit_problems
        if figures is None:
            continue
        failures += misses(unit, figures)
        rows.append((unit, figures))

    print(f"{'unit':10s} {'cells':>7s} {'area um2':>9s} {'setup WC':>9s} {'hold WC':>8s} "
          f"{'setup BC':>9s} {'hold BC':>8s} {'DRC':>4s} {'unrouted':>8s}")
    for unit, f in rows:
        def number(key, form):
            return form.format(f[key]) if key in f else "-"
        print(f"{unit:10s} {number('cells', '{:7.0f}')} {number('area', '{:9.1f}')} "
              f"{number('setup_WC', '{:9.1f}')} {number('hold_WC', '{:8.1f}')} "
              f"{number('setup_BC', '{:9.1f}')} {number('hold_BC', '{:8.1f}')} "
              f"{number('detailedroute__route__drc_errors', '{:4.0f}')} "
              f"{number('unrouted', '{:8.0f}')}")
    for line in problems + failures:
        print("FAIL " + line)
    if problems or failures:
        return 1
    print(f"layout: {len(rows)} units routed and timed at {', '.join(CORNERS)} with no miss")
    return 0


if __name__ == "__main__":
    sys.exit(main())
