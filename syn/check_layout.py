#!/usr/bin/env python3
"""Judge a routed unit from the reports of the layout flow."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SIGNOFF_LINES = [
    (re.compile(r"^corner (\S+) (setup|hold) (-?\d+(?:\.\d+)?)$"), "slack"),
    (re.compile(r"^corner (\S+) (setup|hold) none$"), "untimed"),
    (re.compile(r"^nets (\d+) unrouted (\d+)$"), "nets"),
    (re.compile(r"^unrouted (\S+)$"), "unrouted"),
    (re.compile(r"^cells (\d+) area (\d+(?:\.\d+)?)$"), "cells"),
]


def read_signoff(path, faults):
    figures = {"slack": {}, "untimed": [], "unrouted_names": []}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for pattern, kind in SIGNOFF_LINES:
            match = pattern.match(line)
            if match:
                break
        else:
            faults.append(f"{path.name}:{number}: line not understood: {line!r}")
            continue
        if kind == "slack":
            figures["slack"][(match[1], match[2])] = float(match[3])
        elif kind == "untimed":
            figures["untimed"].append((match[1], match[2]))
        elif kind == "nets":
            figures["nets"] = int(match[1])
            figures["unrouted"] = int(match[2])
        elif kind == "unrouted":
            figures["unrouted_names"].append(match[1])
        else:
            figures["cells"] = int(match[1])
            figures["area"] = float(match[2])
    return figures


def read_json(path, faults):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError) as error:
        faults.append(f"{path}: {error}")
        return {}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--name", required=True)
    parser.add_argument("--reports", required=True, type=Path)
    parser.add_argument("--logs", required=True, type=Path)
    parser.add_argument("--summary", type=Path)
    args = parser.parse_args()

    faults = []
    print(f"check layout {args.name}: reading {args.reports} and {args.logs}")

    # Check that every report is there
    signoff = args.reports / "6_signoff.rpt"
    drc_report = args.reports / "5_route_drc.rpt"
    route_metrics = args.logs / "5_2_route.json"
    final_metrics = args.logs / "6_report.json"
    for path in (signoff, drc_report, route_metrics, final_metrics):
        if not path.is_file():
            faults.append(f"{path} is missing")
    if faults:
        for fault in faults:
            print(f"check layout {args.name}: {fault}")
        return 1

    # Read the per-corner slacks and the routing census
    figures = read_signoff(signoff, faults)
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) in figures["untimed"]:
                faults.append(f"no timed {check} path at corner {corner}")
            elif (corner, check) not in figures["slack"]:
                faults.append(f"{signoff.name} gives no {check} slack at corner {corner}")
            elif figures["slack"][(corner, check)] < 0:
                faults.append(f"{check} slack {figures['slack'][(corner, check)]} ps at corner {corner}")
    for key in ("nets", "cells"):
        if key not in figures:
            faults.append(f"{signoff.name} has no {key} line")
    if figures.get("unrouted", 0) or figures["unrouted_names"]:
        faults.append(f"{figures.get('unrouted')} nets are not routed, first {figures['unrouted_names'][:5]}")

    # Count router DRC violations, from the metrics and from the violation report
    route = read_json(route_metrics, faults)
    drc_errors = route.get("detailedroute__route__drc_errors")
    if drc_errors is None:
        faults.append(f"{route_metrics.name} gives no DRC count")
    elif drc_errors != 0:
        faults.append(f"{drc_errors} DRC violations after routing")
    drc_lines = [line for line in drc_report.read_text().splitlines() if line.strip()]
    if drc_lines:
        faults.append(f"{drc_report.name} lists violations ({len(drc_lines)} lines)")

    # Cross-check the worst slacks of the flow's own final report
    final = read_json(final_metrics, faults)
    for key in ("finish__timing__setup__ws", "finish__timing__hold__ws"):
        value = final.get(key)
        if not isinstance(value, (int, float)):
            faults.append(f"{final_metrics.name} gives no {key}")
        elif value < 0:
            faults.append(f"{key} is {value} ps")

    slack = figures["slack"]
    line = (f"{args.name} cells {figures.get('cells')} area_um2 {figures.get('area')}"
            f" wc_setup {slack.get(('WC', 'setup'))} wc_hold {slack.get(('WC', 'hold'))}"
            f" bc_setup {slack.get(('BC', 'setup'))} bc_hold {slack.get(('BC', 'hold'))}"
            f" nets {figures.get('nets')} unrouted {figures.get('unrouted')} drc {drc_errors}")
    print(f"check layout {line}")
    if args.summary:
        args.summary.write_text(line + ("\n" if not faults else " failed\n"))

    for fault in faults:
        print(f"check layout {args.name}: {fault}")
    if faults:
        print(f"check layout {args.name}: failed")
        return 1
    print(f"check layout {args.name}: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
