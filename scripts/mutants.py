#!/usr/bin/env python3
"""Mutant table: draw one-line RTL faults and run each against its test"""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
import traceback
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(REPO / "scripts"))
import run_tests as runner  # noqa: E402
sys.path.insert(0, str(REPO / "formal" / "mutants"))
import prove as proofs  # noqa: E402
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
KILLS = REPO / "dv" / "mutants" / "kills.tsv"
HEADER = (
    "# Deliberate test bugs. Each row is a one-line fault planted in a copy of\n"
    "# the RTL to check that the named test catches it. None of them is ever\n"
    "# applied to the product. Columns: id, unit, kind, file, line, old text,\n"
    "# new text, test (a filter on test names). Rows are only ever added. When\n"
    "# a row's line is gone, its fault goes on the line that now does the same\n"
    "# job, in a new row. An id is never used again, but for 30, which was\n"
    "# given twice before this rule was kept.\n"
)
LAST_ID = re.compile(r"^# Last id used: (\d+)$", re.M)
COLUMNS = ("id", "unit", "kind", "file", "line", "old", "new", "test")
SURVIVOR_STATES = ("waived", "known", "proved")
COUNTS = ("killed", "proved", "waived", "known survivors", "failed")
KILLS_HEADER = (
    "# Written by scripts/mutants.py run: for each mutant id, the test that\n"
    "# killed it last. A run tries that test first, and the other tests of\n"
    "# the row's filter, one build at a time, only when it does not kill.\n"
)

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


def last_id(rows):
    """Highest id ever given, including rows since dropped."""
    text = TABLE.read_text() if TABLE.exists() else ""
    match = LAST_ID.search(text)
    return max([int(row["id"]) for row in rows] + [int(match.group(1)) if match else 0])


def write_table(rows, highest):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w") as handle:
        handle.write(HEADER)
        handle.write(f"# Last id used: {highest}\n")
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
    kinds = [args.kind] if args.kind else ["control", "data"]
    if any(row["unit"] == args.unit and row["kind"] in kinds for row in rows):
        raise SystemExit(f"mutants: unit {args.unit} already has {' or '.join(kinds)} rows; "
                         "a later draw only adds a unit, or a kind of a unit, that has none")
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
    if args.kind == "data":
        control = []
    elif args.kind == "control":
        data = []
    want_control = (args.count + 1) // 2 if not args.kind else args.count
    picks = shuffled(control, args.unit, "control")[:want_control]
    picks += shuffled(data, args.unit, "data")[: args.count - len(picks)]
    if len(picks) < args.count:
        picks += [k for k in shuffled(control, args.unit, "control") if k not in picks][: args.count - len(picks)]
    next_id = last_id(rows) + 1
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
    write_table(rows, next_id - 1)


def prepare_copy(row, work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for folder in ("rtl", "dv", "tools", "scripts"):
        shutil.copytree(REPO / folder, work / folder)
    return apply_fault(row, work)


def apply_fault(row, root):
    """Plant a row's fault in the copy of the RTL under root; False if its line is gone."""
    target = root / row["file"]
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


RESULT_LINE = re.compile(r"^\[\d+/\d+\] (PASS|FAIL|KNOWN) \S+ (\S+) \([0-9.]+ s\)(?:: (.*))?$", re.M)
CLOSING_LINE = re.compile(r"^(\d+) passed, (\d+) failed$", re.M)
NO_KILL = re.compile(r"^(build failed|build timed out|timed out after \d+ s|runner error)")


def run_tests(root, out, test_filter, log_path, first_fail, names=()):
    command = [sys.executable, str(root / "scripts" / "run_tests.py"), "--root", str(root),
               "--out", str(out), "--sim", "verilator", "-j", "1"]
    command += ["--names", ",".join(names)] if names else ["--filter", test_filter]
    if first_fail:
        command.append("--first-fail")
    # Builds of every copy share the compiler cache of the tests. Coverage
    # is never measured on a mutant.
    env = dict(os.environ, COVERAGE="0")
    env.setdefault("CCACHE_DIR", str(REPO / "build" / "ccache"))
    result = subprocess.run(command, capture_output=True, text=True, cwd=root, env=env)
    output = result.stdout + result.stderr
    log_path.write_text(output)
    return result.returncode, output


def verdict(output):
    """Judge a mutant's run from the runner's result lines; return (verdict, killing test)."""
    failures = [(name, reason or "") for status, name, reason in RESULT_LINE.findall(output) if status == "FAIL"]
    killers = [name for name, reason in failures if not NO_KILL.match(reason)]
    if killers:
        return "killed", killers[0]
    if any(reason.startswith("build") for _, reason in failures):
        return "does not build", ""
    if any(reason.startswith("runner error") for _, reason in failures):
        return "runner error", ""
    if failures:
        return "wall-clock time-out (no kill)", ""
    closing = CLOSING_LINE.search(output)
    if closing and int(closing.group(1)) > 0:
        return "survived", ""
    return "runner error", ""


def ran_tests(output):
    return {name for _, name, _ in RESULT_LINE.findall(output)}


def spent(out):
    """Processor seconds of the builds and runs that a runner's times.tsv records."""
    path = out / "times.tsv"
    if not path.is_file():
        return 0.0
    total = 0.0
    for line in path.read_text().splitlines():
        fields = line.split("\t")
        if len(fields) >= 6 and fields[0] in ("build", "run"):
            try:
                total += float(fields[5])
            except ValueError:
                pass
    return total


def baseline(test_filter):
    """Run a filter's tests on the unchanged RTL; return an empty string if they pass."""
    index = hashlib.sha1(test_filter.encode()).hexdigest()[:8]
    out = REPO / "build" / "mutants" / "base" / index
    out.mkdir(parents=True, exist_ok=True)
    code, output = run_tests(REPO, out / "test", test_filter, out / "run.log", False)
    closing = CLOSING_LINE.search(output)
    if code != 0 or not closing or int(closing.group(1)) == 0:
        return f"tests of '{test_filter}' do not pass unchanged (log {out / 'run.log'})"
    return ""


def tests_of(test_filter):
    """Verilator tests that a row's filter selects, in list order.

    A test listed as a known failure is left out, because it fails on the
    unchanged RTL and so cannot tell whether a mutant is caught.
    """
    tests, errors = runner.read_test_lists(REPO)
    if errors:
        raise RuntimeError("test lists: " + "; ".join(errors))
    pattern = re.compile(test_filter)
    return [test for test in tests if pattern.search(test.name) and "verilator" in test.sims and not test.known]


def candidate_groups(row, kills, estimates):
    """A row's candidate tests, grouped by testbench build, in the order they are tried.

    The recorded killer goes first, then the unit's own tests, and within a
    build the shortest runs first. The tests of one build run on one build
    of the copy, each until the first that fails.
    """
    candidates = sorted(tests_of(row["test"]), key=lambda test: not test.name.startswith(row["unit"]))
    recorded = kills.get(row["id"])
    candidates.sort(key=lambda test: test.name != recorded)
    groups = {}
    for test in candidates:
        groups.setdefault((test.top, test.filelist), []).append(test)
    ordered = []
    for tests in groups.values():
        first = tests[0] if tests[0].name == recorded else None
        rest = sorted((test for test in tests if test is not first),
                      key=lambda test: estimates.get(("run", "verilator", test.name), test.timeout / 10))
        ordered.append(([first] if first else []) + rest)
    return ordered


def row_estimate(row, kills, survivors, estimates):
    """Processor seconds a row is expected to take, which orders the rows."""
    total = 0.0
    for tests in candidate_groups(row, kills, estimates):
        build = tests[0]
        total += estimates.get(("build", "verilator", build.top, build.filelist), 300.0)
        for test in tests:
            total += estimates.get(("run", "verilator", test.name), test.timeout / 10)
            if test.name == kills.get(row["id"]) and row["id"] not in survivors:
                return total
    return total


def run_one(row, kills, estimates):
    """Run a row's candidate tests, one build at a time, until one kills; return (row, outcome, killer, cost)."""
    start = time.monotonic()
    cpu = 0.0
    work = REPO / "build" / "mutants" / f"m{row['id']}"
    try:
        if not prepare_copy(row, work):
            return row, "line gone", "", (time.monotonic() - start, cpu)
        groups = candidate_groups(row, kills, estimates)
        if not groups:
            return row, "no test matches", "", (time.monotonic() - start, cpu)
        outcome = "survived"
        number = 0
        for tests in groups:
            names = [test.name for test in tests]
            while names:
                log = work / f"run_{number}.log"
                number += 1
                out = work / "build" / "test"
                _, output = run_tests(work, out, "", log, True, names)
                cpu += spent(out)
                # Keep the copy small, since every row of the run has one
                shutil.rmtree(work / "build", ignore_errors=True)
                result, killer = verdict(output)
                if result == "killed":
                    return row, result, killer, (time.monotonic() - start, cpu)
                if result == "runner error":
                    detail = runner.first_match(re.compile(r"FAIL|[Ee]rror"), output) or "no result line"
                    return row, f"{result}: {detail} (log {log.relative_to(REPO)})", "", (time.monotonic() - start, cpu)
                if result != "survived":
                    outcome = result
                if result == "does not build":
                    break
                # Try the tests that a wall-clock time-out left unrun
                done = ran_tests(output)
                if not done:
                    return row, f"runner error: no result line (log {log.relative_to(REPO)})", "", \
                        (time.monotonic() - start, cpu)
                names = [name for name in names if name not in done]
        return row, outcome, "", (time.monotonic() - start, cpu)
    except Exception as error:  # a crash of one row fails that row, not the run
        detail = traceback.format_exception_only(error)[-1].strip()
        return row, f"runner error: {detail}", "", (time.monotonic() - start, cpu)
    finally:
        shutil.rmtree(work / "build", ignore_errors=True)


def read_kills():
    kills = {}
    if KILLS.exists():
        for line in KILLS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, _, name = line.partition("\t")
                kills[ident.strip()] = name.strip()
    return kills


def write_kills(kills):
    rows = sorted(kills.items(), key=lambda item: int(item[0]))
    KILLS.write_text(KILLS_HEADER + "".join(f"{ident}\t{name}\n" for ident, name in rows))


def read_survivors(path):
    """Return {id: (state, reason)} of survivors that are waived, known or proved."""
    survivors = {}
    if path:
        if not Path(path).is_file():
            raise SystemExit(f"mutants: survivor list {path} not found")
        for line in Path(path).read_text().splitlines():
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 3 or fields[1] not in SURVIVOR_STATES or not fields[2].strip():
                raise SystemExit(f"mutants: bad survivor line {line!r}, expected id, "
                                 f"{' or '.join(SURVIVOR_STATES)}, reason")
            survivors[fields[0].strip()] = (fields[1], fields[2].strip())
    waived = [ident for ident, (state, _) in survivors.items() if state == "waived"]
    if len(waived) > 2:
        raise SystemExit(f"mutants: {len(waived)} rows waived, at most two may be")
    return survivors


def prove_one(row, checker):
    """Run a proved row's proof of equivalence; return (row, outcome, detail, wall seconds)."""
    start = time.monotonic()
    try:
        passed, detail = proofs.prove(row, REPO / "build" / "mutants" / "proofs", checker)
    except Exception as error:  # a crash of one proof fails that row, not the run
        passed, detail = False, traceback.format_exception_only(error)[-1].strip()
    outcome = "proved" if passed else f"proof failed: {detail}"
    return row, outcome, detail, time.monotonic() - start


def judge(row, outcome, survivors):
    """Sort a row's outcome into one of COUNTS."""
    state = survivors.get(row["id"], ("", ""))[0]
    if outcome == "killed":
        return "killed"
    if outcome == "proved":
        return "proved"
    if outcome == "survived" and state == "waived":
        return "waived"
    if outcome == "survived" and state == "known":
        return "known survivors"
    return "failed"


def run(args):
    rows = read_table()
    if not rows:
        raise SystemExit("mutants: the table is empty")
    units = set(args.units.split(",")) if args.units else None
    chosen = [row for row in rows if units is None or row["unit"] in units]
    if args.id:
        chosen = [row for row in rows if row["id"] in args.id.split(",")]
    if not chosen:
        raise SystemExit("mutants: no row matches the units or ids given")
    survivors = read_survivors(args.survivors)
    checker = args.checker.split()
    proved = [row for row in chosen if survivors.get(row["id"], ("", ""))[0] == "proved"]
    tested = [row for row in chosen if row not in proved]
    print(f"mutants: running {len(chosen)} of {len(rows)} rows, {len(proved)} of them by their proofs",
          flush=True)

    # Check each filter's tests on the unchanged RTL
    filters = sorted({row["test"] for row in tested}) if args.baseline else []
    broken = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test_filter, problem in zip(filters, pool.map(baseline, filters)):
            print(f"baseline '{test_filter}': {problem or 'passed'}", flush=True)
            if problem:
                broken[test_filter] = problem

    # Start the proofs of the proved rows, then apply each other fault and
    # run its tests, the costliest rows first
    results = []
    costs = []
    kills = read_kills()
    estimates = runner.read_estimates(runner.ESTIMATES)
    runnable = [row for row in tested if row["test"] not in broken]
    runnable.sort(key=lambda row: -row_estimate(row, kills, survivors, estimates))
    results += [(row, "tests fail unchanged") for row in tested if row["test"] in broken]
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(prove_one, row, checker): row for row in proved}
        futures.update({pool.submit(run_one, row, kills, estimates): row for row in runnable})
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            if row in proved:
                row, outcome, detail, wall = future.result()
                results.append((row, outcome))
                print(f"mutant {row['id']:>3} {row['unit']:<14} {outcome.split(':')[0]:<30} "
                      f"{row['file']}:{row['line']} [{wall:.0f} s of proof] {detail}", flush=True)
                continue
            try:
                row, outcome, killer, (wall, cpu) = future.result()
            except Exception as error:
                outcome, killer, (wall, cpu) = f"runner error: {error!r}", "", (0.0, 0.0)
            results.append((row, outcome))
            costs.append(cpu)
            if killer:
                kills[row["id"]] = killer
                if args.record:
                    write_kills(kills)
            state, reason = survivors.get(row["id"], ("", ""))
            note = f" ({state}: {reason})" if outcome == "survived" and state else ""
            note += f" by {killer}" if killer else ""
            print(f"mutant {row['id']:>3} {row['unit']:<14} {outcome:<30} {row['file']}:{row['line']} "
                  f"[{wall:.0f} s, {cpu:.0f} s of processor time]{note}", flush=True)

    # Summary
    if costs:
        print(f"mutants: {len(costs)} rows tested in {time.monotonic() - start:.0f} s on {args.jobs} jobs, "
              f"{sum(costs):.0f} s of processor time, {sum(costs) / len(costs):.0f} s a row "
              f"(from {min(costs):.0f} to {max(costs):.0f} s)")
    verdicts = [(row, outcome, judge(row, outcome, survivors)) for row, outcome in results]
    for row, outcome, kind in sorted(verdicts, key=lambda item: int(item[0]["id"])):
        state, reason = survivors.get(row["id"], ("", ""))
        if kind in ("waived", "known survivors", "proved"):
            print(f"  {state}  mutant {row['id']} ({row['unit']}) survives: {reason}")
        elif kind == "killed" and state:
            print(f"  note  mutant {row['id']} ({row['unit']}) is killed but listed as {state}")
    for row, outcome, kind in sorted(verdicts, key=lambda item: int(item[0]["id"])):
        if kind == "failed":
            print(f"  FAIL  mutant {row['id']} ({row['unit']}): {outcome}")
    counts = {kind: 0 for kind in COUNTS}
    for _, _, kind in verdicts:
        counts[kind] += 1
    print(f"mutants: {len(verdicts)} rows, " + ", ".join(f"{counts[kind]} {kind}" for kind in COUNTS),
          flush=True)
    return 1 if counts["failed"] else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw", help="draw a unit's share of faults, once")
    d.add_argument("unit")
    d.add_argument("test")
    d.add_argument("count", type=int)
    d.add_argument("files", nargs="+")
    d.add_argument("--kind", choices=("control", "data"),
                   help="draw this kind of line alone, for a unit that has no row of it")
    r = sub.add_parser("run", help="apply each fault to a copy and run its test")
    r.add_argument("--units", default="", help="comma-separated units (default all)")
    r.add_argument("--id", default="", help="comma-separated row ids")
    r.add_argument("-j", "--jobs", type=int, default=4)
    r.add_argument("--no-baseline", dest="baseline", action="store_false",
                   help="skip the run on unchanged RTL, where make test has just passed")
    r.add_argument("--record", action="store_true",
                   help=f"write the killing test of each row to {KILLS.relative_to(REPO)}")
    r.add_argument("--survivors", default="",
                   help="survivors that are waived, known or proved, one 'id<TAB>state<TAB>reason' a line")
    r.add_argument("--checker", default="",
                   help="command that runs the equivalence checker on a proved row's two copies")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    # Report a crash as a failure with its reason, so that a CI log still ends
    # with the steps that follow
    try:
        return run(args)
    except Exception as error:
        detail = traceback.format_exception_only(error)[-1].strip()
        print(f"mutants: FAIL  the run stopped: {detail}", flush=True)
        return 1


if __name__ == "__main__":
    sys.exit(main())
