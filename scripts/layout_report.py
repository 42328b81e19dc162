#!/usr/bin/env python3
"""Table of the units of make pnr"""

import argparse
import json
import re
import sys
from pathlib import Path

RESULT_LINE = re.compile(r"^(\S+)\s+(PASS|FAIL)\s+(PASS|FAIL)\s+(PASS|FAIL)\s+(PASS|FAIL|-)$")
HEADER_LINE = re.compile(r"^unit\s+synth\s+layout\s+equiv\s+gate$")


def number(value, digits=1):
    if value is None:
        return "?"
    if isinstance(value, float):
        return f"{value:.{digits}f}"
    return str(value)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("results", type=Path, help="results.txt of make pnr, one unit a line")
    parser.add_argument("--corners", nargs="+", required=True)
    args = parser.parse_args()

    if not args.results.is_file():
        print(f"FAIL  {args.results} is missing")
        return 1

    # Read the unit results
    lines = args.results.read_text().splitlines()
    problems = []
    units = []
    if not lines or not HEADER_LINE.match(lines[0]):
        problems.append(f"{args.results.name} has no header line")
    for number_, line in enumerate(lines[1:], 2):
        match = RESULT_LINE.match(line)
        if not match:
            problems.append(f"{args.results.name} line {number_} not understood: {line!r}")
            continue
        units.append(match.groups())
    if not units:
        problems.append(f"{args.results.name} lists no unit")

    # Gather each unit's figures
    fields = ["cells", "area", "core_area", "utilization", "drc", "unrouted_nets"]
    for corner in args.corners:
        fields += [f"setup_slack_{corner}", f"setup_tns_{corner}", f"hold_slack_{corner}", f"hold_tns_{corner}"]
    rows = []
    for name, synth, layout, equiv, gate in units:
        summary_path = args.results.parent / name / "layout.json"
        summary = {}
        if summary_path.is_file():
            try:
                summary = json.loads(summary_path.read_text())
            except json.JSONDecodeError as error:
                problems.append(f"{name}: layout.json does not parse: {error}")
        else:
            problems.append(f"{name}: no layout figures (layout.json is missing)")
        missing = [field for field in fields if summary.get(field) is None]
        if summary and missing:
            problems.append(f"{name}: no {', '.join(missing)} in layout.json")
        if "FAIL" in (synth, layout, equiv, gate):
            steps = [step for step, state in zip(("synthesis", "layout", "equivalence", "gate-level test"), (synth, layout, equiv, gate)) if state == "FAIL"]
            problems.append(f"{name}: failed {', '.join(steps)}")
        rows.append((name, summary, equiv))

    # Print the table
    columns = ["unit", "cells", "area", "util"]
    for corner in args.corners:
        columns += [f"{corner} setup", f"{corner} TNS", f"{corner} hold", f"{corner} hold TNS"]
    columns += ["DRC", "unrouted", "equiv"]
    table = [columns]
    for name, summary, equiv in rows:
        utilization = summary.get("utilization")
        row = [
            name,
            number(summary.get("cells")),
            number(summary.get("area")),
            "?" if utilization is None else f"{100 * utilization:.1f}%",
        ]
        for corner in args.corners:
            row += [number(summary.get(f"{kind}_{corner}")) for kind in ("setup_slack", "setup_tns", "hold_slack", "hold_tns")]
        row += [number(summary.get("drc")), number(summary.get("unrouted_nets")), equiv]
        table.append(row)
    widths = [max(len(row[index]) for row in table) for index in range(len(columns))]
    print("pnr figures (area in um2, slack in ps)")
    for row in table:
        print("  ".join(cell.ljust(width) if index == 0 else cell.rjust(width) for index, (cell, width) in enumerate(zip(row, widths))))

    for problem in problems:
        print(f"FAIL  {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
