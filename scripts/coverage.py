#!/usr/bin/env python3
"""Line and branch coverage of the RTL, per unit"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TARGET = 90.0

# Units by RTL file name, first match wins
UNITS = [
    ("link", r"rtl/link/|rtl/fi/ats_fi_entry_"),
    ("csr", r"rtl/csr/"),
    ("packer", r"rtl/fi/ats_fi_packer"),
    ("voq_bm", r"rtl/fi/ats_fi_voq_bm"),
    ("voq_sched", r"rtl/fi/ats_fi_voq_sched"),
    ("credit_sched", r"rtl/fi/ats_fi_credit_sched"),
    ("spray", r"rtl/fi/ats_fi_spray"),
    ("reseq", r"rtl/fi/ats_fi_reseq"),
    ("egress", r"rtl/fi/ats_fi_egress"),
    ("fi_top", r"rtl/fi/ats_fi_top"),
    ("pe_ingress", r"rtl/pe/ats_pe_(ingress|input|route_table|entry_switch)"),
    ("pe_buffer", r"rtl/pe/ats_pe_buffer"),
    ("pe_out_sched", r"rtl/pe/ats_pe_out_sched"),
    ("pe_top", r"rtl/pe/ats_pe_(top|core)"),
    ("common", r"rtl/common/"),
]

# Files left out of the figures, each with its reason
EXCLUDED = [
    (r"rtl/sim/", "behavioural models of the SRAM macros, which are not taped out"),
    (r"rtl/common/ats_ram_1r1w_asap7|rtl/common/ats_ram_1rw_asap7",
     "macro tiling read only with ATS_ASAP7_MACROS defined, which simulation does not define"),
]


def unit_of(path):
    for name, pattern in UNITS:
        if re.search(pattern, path):
            return name
    return None


def excluded(path):
    for pattern, reason in EXCLUDED:
        if re.search(pattern, path):
            return reason
    return None


def read_points(path):
    """Return {file: (lines {number: hits}, arms {point: hits})} from a coverage database."""
    points = {}
    for raw in path.read_text(errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        body, _, count = raw[3:].rpartition("' ")
        fields = dict(item.split("\002", 1) for item in body.split("\001") if "\002" in item)
        key = (fields.get("f", ""), fields.get("l", ""), fields.get("n", ""),
               fields.get("t", ""), fields.get("o", ""), fields.get("S", ""))
        points[key] = points.get(key, 0) + int(count)
    files = {}
    for (name, line, column, kind, comment, span), hits in points.items():
        lines, arms = files.setdefault(name, ({}, {}))
        if kind == "line":
            for number in span_lines(span or line):
                lines[number] = lines.get(number, 0) + hits
        # Each arm of an if, case or conditional is a point of its own. A
        # line point other than a plain block is the arm that it opens.
        if kind == "branch" or (kind == "line" and comment != "block"):
            arm = (line, column, kind, comment)
            arms[arm] = arms.get(arm, 0) + hits
    return files


def span_lines(span):
    numbers = []
    for part in span.split(","):
        low, _, high = part.partition("-")
        if low.isdigit():
            numbers += range(int(low), int(high or low) + 1)
    return numbers


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(REPO / "build" / "coverage"),
                        help="test output folder that holds verilator/*/coverage.dat")
    args = parser.parse_args()
    out = Path(args.out)

    # Merge the runs
    runs = sorted(out.glob("verilator/*/coverage.dat"))
    if not runs:
        print(f"coverage: no coverage.dat under {out}/verilator")
        return 1
    print(f"coverage: merging {len(runs)} runs", flush=True)
    merged = out / "merged.dat"
    result = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, runs)],
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        print(f"coverage: verilator_coverage failed: {result.stderr.strip()}")
        return 1
    # An HTML-ready trace file for genhtml, where it is installed
    subprocess.run(["verilator_coverage", "--write-info", str(out / "merged.info"), str(merged)],
                   capture_output=True, text=True)

    # Sum by unit
    totals = {}
    unmapped = []
    skipped = {}
    for name, (lines, branches) in read_points(merged).items():
        path = Path(name).resolve()
        relative = str(path.relative_to(REPO)) if path.is_relative_to(REPO) else name
        relative = re.sub(r"^.*?(?=rtl/)", "", relative) if "/rtl/" in "/" + relative else relative
        if not relative.startswith("rtl/"):
            continue
        reason = excluded(relative)
        if reason:
            skipped[relative] = reason
            continue
        unit = unit_of(relative)
        if unit is None:
            unmapped.append(relative)
            continue
        entry = totals.setdefault(unit, [0, 0, 0, 0])
        entry[0] += sum(1 for hits in lines.values() if hits)
        entry[1] += len(lines)
        entry[2] += sum(1 for hits in branches.values() if hits)
        entry[3] += len(branches)

    # Report
    report = [f"{'unit':<14} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}  target {TARGET:.0f}%"]
    below = 0
    for name, _ in UNITS:
        if name not in totals:
            report.append(f"{name:<14} {'no data':>15}")
            below += 1
            continue
        line_hit, line_total, branch_hit, branch_total = totals[name]
        line_pct = percent(line_hit, line_total)
        branch_pct = percent(branch_hit, branch_total)
        met = line_pct >= TARGET and branch_pct >= TARGET
        below += 0 if met else 1
        report.append(f"{name:<14} {line_hit:>7}/{line_total:<7} {line_pct:>7.1f} "
                      f"{branch_hit:>7}/{branch_total:<7} {branch_pct:>8.1f}  {'met' if met else 'missed'}")
    all_lines = [sum(v[i] for v in totals.values()) for i in range(4)]
    report.append(f"{'all':<14} {all_lines[0]:>7}/{all_lines[1]:<7} {percent(all_lines[0], all_lines[1]):>7.1f} "
                  f"{all_lines[2]:>7}/{all_lines[3]:<7} {percent(all_lines[2], all_lines[3]):>8.1f}")
    for relative, reason in sorted(skipped.items()):
        report.append(f"excluded {relative}: {reason}")
    for relative in unmapped:
        report.append(f"FAIL  {relative} belongs to no unit")
    text = "\n".join(report) + "\n"
    (out / "report.txt").write_text(text)
    print(text, end="")
    print(f"coverage: {below} unit(s) below {TARGET:.0f}%, report in {out / 'report.txt'}")
    return 1 if below or unmapped else 0


if __name__ == "__main__":
    sys.exit(main())
