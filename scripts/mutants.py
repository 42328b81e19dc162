#!/usr/bin/env python3
"""Mutant table: draw one-line RTL faults and run each against its test"""

import argparse
import concurrent.futures
import hashlib
import re
import shutil
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
HEADER = (
    "# Deliberate test bugs. Each row is a one-line fault planted in a copy of\n"
    "# the RTL to check that the named test catches it. None of them is ever\n"
    "# applied to the product. Columns: id, unit, kind, file, line, old text,\n"
    "# new text, test (a filter on test names). Rows are only ever added, except a row that does not\n"
    "# build or whose line is gone.\n"
)
COLUMNS = ("id", "unit", "kind", "file", "line", "old", "new", "test")

# Fault operators, tried in this order from a rotating start
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " <= "),
    (" > ", " >= "),
    (" >= ", " > "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]
CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|enable|_en|grant|gnt|req|full|empty|busy|up|down)\w*", re.I)
SKIP_LINE = re.compile(r"^\s*(//|input|output|inout|localparam|parameter|typedef|import|module|endmodule|`|assert|assume|cover)")


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line.startswith("#") or not line.strip() or line.startswith("id\t"):
                continue
            fields = line.split("\t")
            if len(fields) != len(COLUMNS):
                raise SystemExit(f"mutants: bad row in table: {line!r}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")


def applicable(text, start):
    code = text.split("//")[0]
    for step in range(len(OPERATORS)):
        old, new = OPERATORS[(start + step) % len(OPERATORS)]
        if old in code:
            if old == "!" and ("!=" in code and code.count("!") == code.count("!=")):
                continue
            return old, new
    return None


def seeded_source(unit):
    path = REPO / "build" / "mutants" / f"random_{unit}.bin"
    path.parent.mkdir(parents=True, exist_ok=True)
    data = b""
    block = unit.encode()
    while len(data) < 1 << 16:
        block = hashlib.sha256(block).digest()
        data += block
    path.write_bytes(data)
    return path


def shuffled(lines, unit, tag):
    source = seeded_source(unit + tag)
    text = "\n".join(lines) + "\n"
    result = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def draw(args):
    rows = read_table()
    if any(row["unit"] == args.unit for row in rows):
        raise SystemExit(f"mutants: unit {args.unit} already drawn; later draws only add other units")
    control, data = [], []
    for name in args.files:
        path = REPO / name
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if SKIP_LINE.match(text) or not text.strip():
                continue
            if applicable(text, 0) is None:
                continue
            key = f"{name}:{number}"
            (control if CONTROL_WORDS.search(text.split("//")[0]) else data).append(key)
    want_control = (args.count + 1) // 2
    picks = shuffled(control, args.unit, "control")[:want_control]
    picks += shuffled(data, args.unit, "data")[: args.count - len(picks)]
    if len(picks) < args.count:
        picks += [k for k in shuffled(control, args.unit, "control") if k not in picks][: args.count - len(picks)]
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for key in picks:
        name, number = key.rsplit(":", 1)
        text = (REPO / name).read_text().splitlines()[int(number) - 1]
        old, new = applicable(text, next_id)
        code = text.split("//")[0].rstrip()
        rows.append({
            "id": str(next_id), "unit": args.unit,
            "kind": "control" if key in control else "data",
            "file": name, "line": number,
            "old": code.strip(), "new": code.replace(old, new, 1).strip(),
            "test": args.test,
        })
        print(f"drew {next_id}: {key}: {old!r} -> {new!r}")
        next_id += 1
    write_table(rows)


def prepare_copy(row, work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for folder in ("rtl", "dv", "tools", "scripts"):
        shutil.copytree(REPO / folder, work / folder)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    # Take the recorded line, or the nearest line holding the same text if
    # edits above it have moved it
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        holders = [i for i, text in enumerate(lines) if row["old"] in text]
        if not holders:
            return False
        index = min(holders, key=lambda i: abs(i - index))
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return True


def run_one(row):
    work = REPO / "build" / "mutants" / f"m{row['id']}"
    if not prepare_copy(row, work):
        return row, "line gone"
    command = [sys.executable, str(work / "scripts" / "run_tests.py"), "--root", str(work),
               "--out", str(work / "build" / "test"), "--sim", "verilator", "-j", "1",
               "--filter", row["test"]]
    result = subprocess.run(command, capture_output=True, text=True, cwd=work)
    output = result.stdout + result.stderr
    (work / "run.log").write_text(output)
    if "build failed" in output:
        return row, "does not build"
    if "timed out" in output:
        return row, "wall-clock time-out (no kill)"
    if re.search(r"^\s*FAIL\s", output, re.M):
        return row, "killed"
    if re.search(r"^0 passed, 0 failed", output, re.M) or "no test" in output.lower():
        return row, "test not found"
    if result.returncode != 0:
        return row, "runner error"
    return row, "survived"


def run(args):
    rows = read_table()
    if not rows:
        raise SystemExit("mutants: the table is empty")
    units = set(args.units.split(",")) if args.units else None
    chosen = [row for row in rows if units is None or row["unit"] in units]
    if args.id:
        chosen = [row for row in rows if row["id"] in args.id.split(",")]
    print(f"mutants: running {len(chosen)} of {len(rows)} rows", flush=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict in pool.map(run_one, chosen):
            results.append((row, verdict))
            print(f"mutant {row['id']:>3} {row['unit']:<14} {verdict:<30} {row['file']}:{row['line']}", flush=True)
    killed = sum(1 for _, v in results if v == "killed")
    bad = [(r, v) for r, v in results if v != "killed"]
    print(f"mutants: {killed} killed, {len(bad)} not killed")
    return 0 if not bad else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw", help="draw a unit's share of faults, once")
    d.add_argument("unit")
    d.add_argument("test")
    d.add_argument("count", type=int)
    d.add_argument("files", nargs="+")
    r = sub.add_parser("run", help="apply each fault to a copy and run its test")
    r.add_argument("--units", default="", help="comma-separated units (default all)")
    r.add_argument("--id", default="", help="comma-separated row ids")
    r.add_argument("-j", "--jobs", type=int, default=4)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
