#!/usr/bin/env python3
"""Read the flow's reports of the routed top and fail on a miss or a missing section."""

import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
PLATFORM = "asap7"
DESIGN = "fg_top"

# Lines of the corner report: worst slack with its path end, then plain figures
SLACK_LINE = re.compile(r"^(setup|hold)_(WC|BC) (-?\d+\.\d+) (\S+)$")
FIGURE_LINE = re.compile(r"^(cells|hold_buffers|area|core_area|nets|unrouted) (\d+(?:\.\d+)?)$")
CORNER_KEYS = ([f"{check}_{corner}" for corner in CORNERS for check in ("setup", "hold")]
               + ["cells", "hold_buffers", "area", "core_area", "nets", "unrouted"])

ROUTE_KEYS = {"detailedroute__route__drc_errors": "router DRC violations",
              "detailedroute__antenna__violating__nets": "antenna nets"}
FINISH_COUNTS = {"max slew violation count": "slew violations",
                 "max cap violation count": "capacitance violations",
                 "max fanout violation count": "fanout violations"}


def read_json(path, keys, figures, problems):
    if not path.exists():
        problems.append(f"{path} is missing")
        return
    metrics = json.loads(path.read_text())
    for key in keys:
        value = metrics.get(key)
        if isinstance(value, (int, float)) and not isinstance(value, bool):
            figures[key] = value
        else:
            problems.append(f"{path.name} has no number for {key}")


def read_corners(path, figures, problems):
    if not path.exists():
        problems.append(f"{path} is missing")
        return
    for line in path.read_text().splitlines():
        slack = SLACK_LINE.match(line)
        figure = FIGURE_LINE.match(line)
        if slack:
            key = f"{slack.group(1)}_{slack.group(2)}"
            figures[key] = float(slack.group(3))
            figures[key + "_end"] = slack.group(4)
        elif figure:
            figures[figure.group(1)] = float(figure.group(2))
        else:
            problems.append(f"{path.name}: line not understood: {line!r}")
    for key in CORNER_KEYS:
        if key not in figures:
            problems.append(f"{path.name} has no line '{key}'")


def read_finish(path, figures, problems):
    if not path.exists():
        problems.append(f"{path} is missing")
        return
    text = path.read_text()
    for name in FINISH_COUNTS:
        found = re.findall(rf"^{name} (\d+)$", text, re.MULTILINE)
        if len(found) != 1:
            problems.append(f"{path.name} has {len(found)} lines '{name} N', not one")
        else:
            figures[name] = int(found[0])


def misses(figures):
    found = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = figures.get(f"{check}_{corner}")
            if slack is not None and slack < 0:
                found.append(f"{check} slack {slack:.1f} ps at {corner} "
                             f"({figures[f'{check}_{corner}_end']})")
    counts = {"unrouted": "unrouted nets", **ROUTE_KEYS, **FINISH_COUNTS}
    for key, label in counts.items():
        if figures.get(key, 0) > 0:
            found.append(f"{int(figures[key])} {label}")
    return found


def summary(figures):
    def number(key, form):
        return form.format(figures[key]) if key in figures else "-"

    utilization = "-"
    if figures.get("core_area"):
        utilization = f"{100.0 * figures['area'] / figures['core_area']:.1f} %"
    lines = [f"cells            {number('cells', '{:.0f}')}",
             f"hold buffers     {number('hold_buffers', '{:.0f}')}",
             f"area             {number('area', '{:.1f}')} um2",
             f"utilization      {utilization}",
             f"nets             {number('nets', '{:.0f}')}, {number('unrouted', '{:.0f}')} unrouted",
             f"DRC violations   {number('detailedroute__route__drc_errors', '{:.0f}')}"]
    for corner in CORNERS:
        for check in ("setup", "hold"):
            key = f"{check}_{corner}"
            lines.append(f"{check:5s} {corner}         {number(key, '{:.1f}')} ps  "
                         f"{figures.get(key + '_end', '')}")
    return lines


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check_layout.py WORK_DIR SUMMARY_FILE")
    work = pathlib.Path(sys.argv[1])
    logs = work / "logs" / PLATFORM / DESIGN / "base"
    reports = work / "reports" / PLATFORM / DESIGN / "base"

    figures, problems = {}, []
    read_json(logs / "5_2_route.json", ROUTE_KEYS, figures, problems)
    read_finish(reports / "6_finish.rpt", figures, problems)
    read_corners(reports / "6_corners.rpt", figures, problems)

    lines = summary(figures)
    lines += [f"FAIL {line}" for line in problems + misses(figures)]
    failed = any(line.startswith("FAIL") for line in lines)
    if not failed:
        lines.append(f"layout: routed and timed at {' and '.join(CORNERS)} with no miss")
    text = "\n".join(lines) + "\n"
    pathlib.Path(sys.argv[2]).write_text(text)
    print(text, end="")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
