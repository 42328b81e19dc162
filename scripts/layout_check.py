#!/usr/bin/env python3
"""Judge one routed unit of make pnr"""

import argparse
import json
import re
import sys
from pathlib import Path

SIGNOFF_LINE = re.compile(r"^(setup_slack|hold_slack|setup_tns|hold_tns) (\S+) (-?[0-9]+\.[0-9]+)$|^(constraint_findings|signal_nets|unrouted_nets) ([0-9]+)$")
DRC_ENTRY = re.compile(r"^\s*violation type:", re.IGNORECASE)


def load_json(path, problems):
    if not path.is_file():
        problems.append(f"{path.name} is missing")
        return {}
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        problems.append(f"{path.name} does not parse: {error}")
        return {}


def metric(data, key, name, problems):
    if key not in data:
        problems.append(f"{key} is missing from {name}")
        return None
    return data[key]


def read_signoff(path, corners, problems):
    values = {}
    if not path.is_file():
        problems.append(f"{path.name} is missing")
        return values
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = SIGNOFF_LINE.match(line)
        if not match:
            problems.append(f"{path.name} line {number} not understood: {line!r}")
        elif match.group(1):
            values[(match.group(1), match.group(2))] = float(match.group(3))
        else:
            values[match.group(4)] = int(match.group(5))
    for corner in corners:
        for kind in ("setup_slack", "hold_slack", "setup_tns", "hold_tns"):
            if (kind, corner) not in values:
                problems.append(f"no {kind} at corner {corner} in {path.name}")
    for key in ("constraint_findings", "signal_nets", "unrouted_nets"):
        if key not in values:
            problems.append(f"no {key} in {path.name}")
    return values


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flow", required=True, type=Path, help="work folder of the flow")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--design", required=True)
    parser.add_argument("--name", required=True, help="unit name in the results")
    parser.add_argument("--corners", nargs="+", required=True)
    parser.add_argument("--time", required=True, type=Path, help="elapsed seconds and peak kilobytes of the flow")
    parser.add_argument("--summary", required=True, type=Path, help="JSON file of the results")
    args = parser.parse_args()

    problems = []
    base = Path(args.platform) / args.design / "base"
    logs = args.flow / "logs" / base
    reports = args.flow / "reports" / base
    results = args.flow / "results" / base

    # Router
    route = load_json(logs / "5_2_route.json", problems)
    drc = metric(route, "detailedroute__route__drc_errors", "5_2_route.json", problems)
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        problems.append(f"{drc_report.name} is missing")
    elif sum(1 for line in drc_report.read_text().splitlines() if DRC_ENTRY.match(line)) != (drc or 0):
        problems.append(f"{drc_report.name} disagrees with the router's count of {drc}")

    # Design figures
    finish = load_json(logs / "6_report.json", problems)
    figures = {}
    for key, name in (
        ("finish__design__instance__count__stdcell", "cells"),
        ("finish__design__instance__count__macros", "macros"),
        ("finish__design__instance__area", "area"),
        ("finish__design__core__area", "core_area"),
        ("finish__design__instance__utilization", "utilization"),
    ):
        figures[name] = metric(finish, key, "6_report.json", problems)

    # Sign-off timing and wiring
    signoff = read_signoff(reports / "signoff.txt", args.corners, problems)

    # Run time and memory
    seconds = memory_kb = None
    if args.time.is_file():
        # A failed command puts its exit status on a line above the figures
        lines = args.time.read_text().strip().splitlines()
        match = re.fullmatch(r"([0-9.]+) ([0-9]+)", lines[-1] if lines else "")
        if match:
            seconds, memory_kb = float(match.group(1)), int(match.group(2))
        else:
            problems.append(f"{args.time.name} not understood")
    else:
        problems.append(f"{args.time.name} is missing")

    if not (results / "6_final.gds").is_file():
        problems.append("6_final.gds is missing")
    if not (results / "6_final.v").is_file():
        problems.append("6_final.v is missing")

    # Conditions
    failures = []
    if drc:
        failures.append(f"{drc} router DRC violations")
    if signoff.get("unrouted_nets"):
        failures.append(f"{signoff['unrouted_nets']} nets not routed")
    if signoff.get("signal_nets") == 0:
        failures.append("no signal net found")
    if signoff.get("constraint_findings"):
        failures.append(f"{signoff['constraint_findings']} constraint findings (reports/.../signoff_constraints.txt)")
    for (kind, corner), value in sorted((k, v) for k, v in signoff.items() if isinstance(k, tuple)):
        if value < 0:
            failures.append(f"{kind.replace('_', ' ')} {value} ps at {corner}")

    slack_text = " ".join(
        f"{corner} setup {signoff.get(('setup_slack', corner))} (TNS {signoff.get(('setup_tns', corner))}) hold {signoff.get(('hold_slack', corner))} (TNS {signoff.get(('hold_tns', corner))})"
        for corner in args.corners
    )
    summary = {
        "unit": args.name,
        "design": args.design,
        **figures,
        "seconds": seconds,
        "memory_mb": None if memory_kb is None else round(memory_kb / 1024),
        "drc": drc,
        **{f"{kind}_{corner}": signoff.get((kind, corner)) for corner in args.corners for kind in ("setup_slack", "hold_slack", "setup_tns", "hold_tns")},
        "unrouted_nets": signoff.get("unrouted_nets"),
        "passed": not problems and not failures,
    }
    args.summary.write_text(json.dumps(summary, indent=2) + "\n")

    text = (
        f"{figures.get('cells')} cells, {figures.get('macros')} macros, area {figures.get('area')} um2, core {figures.get('core_area')} um2, "
        f"utilization {figures.get('utilization')}, {seconds} s, {summary['memory_mb']} MB, "
        f"DRC {drc}, unrouted {signoff.get('unrouted_nets')}, slack (ps) {slack_text}"
    )
    if problems or failures:
        print(f"FAIL  {args.name} layout: {text}")
        for line in problems + failures:
            print(f"      {line}")
        return 1
    print(f"PASS  {args.name} layout: {text}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
