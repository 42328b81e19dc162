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
    ("session", r"rtl/fi/ats_fi_session"),
    ("refresh_pace", r"rtl/fi/ats_fi_refresh_pace"),
    ("fi_top", r"rtl/fi/ats_fi_top"),
    ("pe_ingress", r"rtl/pe/ats_pe_(ingress|input|route_table|entry_switch)"),
    ("pe_group_table", r"rtl/pe/ats_pe_group_table"),
    ("pe_mcast_allow", r"rtl/pe/ats_pe_mcast_allow"),
    ("pe_buffer", r"rtl/pe/ats_pe_buffer"),
    ("pe_out_sched", r"rtl/pe/ats_pe_out_sched"),
    ("pe_top", r"rtl/pe/ats_pe_(top|core|class_stat)"),
    ("common", r"rtl/common/"),
]

# Files left out of the figures, each with its reason
EXCLUDED = []


def read_exclusions(path):
    """Return [(pattern, reason)] from an exclusion file; every line needs a reason."""
    exclusions = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        pattern, _, reason = line.partition("\t")
        if not pattern.strip() or not reason.strip():
            raise ValueError(f"{path}:{number}: expected a pattern, a tab and a reason")
        re.compile(pattern)
        exclusions.append((pattern.strip(), reason.strip()))
    return exclusions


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


def read_points(path, covers=None):
    """Return {file: (lines {number: hits}, arms {point: hits})} from a coverage database.

    Cover statements, where a dictionary is given, are summed into it by
    file, line and name over every instance.
    """
    points = {}
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not raw.startswith("C '"):
            if raw.strip() and not raw.startswith("#"):
                raise ValueError(f"{path}:{number}: line not understood")
            continue
        body, _, count = raw[3:].rpartition("' ")
        if not count.strip().isdigit():
            raise ValueError(f"{path}:{number}: no hit count")
        fields = dict(item.split("\002", 1) for item in body.split("\001") if "\002" in item)
        if fields.get("t") not in ("line", "branch"):
            if covers is not None:
                key = (fields.get("f", ""), fields.get("l", ""), fields.get("o", "") or fields.get("page", ""))
                covers[key] = covers.get(key, 0) + int(count)
            continue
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
    parser.add_argument("--exclusions", default=str(REPO / "dv" / "coverage" / "exclusions.tsv"),
                        help="files left out of the figures, each with its reason")
    parser.add_argument("--require-target", action="store_true",
                        help=f"fail when a unit is under {TARGET:.0f}% of lines or branches")
    args = parser.parse_args()
    out = Path(args.out)

    # Read the exclusions
    try:
        EXCLUDED[:] = read_exclusions(args.exclusions)
    except (OSError, ValueError, re.error) as error:
        print(f"coverage: FAIL  exclusions not read: {error}")
        return 2

    # Check that every Verilator run left its data
    runs = sorted(out.glob("verilator/*/coverage.dat"))
    folders = [folder for folder in sorted(out.glob("verilator/*"))
               if folder.name != "_build" and (folder / "run.log").exists()]
    missing = [folder.name for folder in folders if not (folder / "coverage.dat").exists()]
    if not runs:
        print(f"coverage: FAIL  no coverage.dat under {out}/verilator")
        return 2
    for name in missing:
        print(f"coverage: FAIL  test {name} left no coverage.dat")

    # Merge the runs
    print(f"coverage: merging {len(runs)} runs", flush=True)
    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    result = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, runs)],
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        print(f"coverage: FAIL  verilator_coverage failed: {result.stderr.strip()}")
        return 2
    # An HTML-ready trace file for genhtml, where it is installed
    subprocess.run(["verilator_coverage", "--write-info", str(out / "merged.info"), str(merged)],
                   capture_output=True, text=True)

    # Sum by unit
    totals = {}
    unmapped = []
    skipped = {}
    covers = {}
    try:
        files = read_points(merged, covers)
    except ValueError as error:
        print(f"coverage: FAIL  {error}")
        return 2
    for name, (lines, branches) in files.items():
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
    below, no_data = [], []
    for name, _ in UNITS:
        if name not in totals or not totals[name][1]:
            report.append(f"{name:<14} {'no data':>15}")
            no_data.append(name)
            continue
        line_hit, line_total, branch_hit, branch_total = totals[name]
        line_pct = percent(line_hit, line_total)
        branch_pct = percent(branch_hit, branch_total)
        met = line_pct >= TARGET and branch_pct >= TARGET
        if not met:
            below.append(name)
        report.append(f"{name:<14} {line_hit:>7}/{line_total:<7} {line_pct:>7.1f} "
                      f"{branch_hit:>7}/{branch_total:<7} {branch_pct:>8.1f}  {'met' if met else 'missed'}")
    all_lines = [sum(v[i] for v in totals.values()) for i in range(4)]
    report.append(f"{'all':<14} {all_lines[0]:>7}/{all_lines[1]:<7} {percent(all_lines[0], all_lines[1]):>7.1f} "
                  f"{all_lines[2]:>7}/{all_lines[3]:<7} {percent(all_lines[2], all_lines[3]):>8.1f}")
    for relative, reason in sorted(skipped.items()):
        report.append(f"excluded {relative}: {reason}")
    for relative in unmapped:
        report.append(f"FAIL  {relative} belongs to no unit")

    # Cover statements of the checkers and testbenches, summed over instances
    if covers:
        report.append("")
        report.append(f"{'hits':>10}  cover statement")
        for (name, line, label), hits in sorted(covers.items()):
            path = Path(name)
            relative = str(path.relative_to(REPO)) if path.is_absolute() and path.is_relative_to(REPO) else name
            report.append(f"{hits:>10}  {relative}:{line} {label}")
        never = sum(1 for hits in covers.values() if not hits)
        report.append(f"{len(covers)} cover statements, {never} never hit")
    text = "\n".join(report) + "\n"
    (out / "report.txt").write_text(text)
    print(text, end="")

    # Verdict
    print(f"coverage: {len(below)} unit(s) below {TARGET:.0f}%"
          + (f" ({', '.join(below)})" if below else "") + f", report in {out / 'report.txt'}")
    if missing or unmapped or no_data:
        print("coverage: FAIL  the figures are incomplete")
        return 2
    if below and args.require_target:
        return 1
    if below:
        print("coverage: the target is not yet required, so the units below it do not fail this step")
    return 0


if __name__ == "__main__":
    sys.exit(main())
