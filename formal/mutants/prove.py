#!/usr/bin/env python3
"""Equivalence proofs of surviving mutants"""

import argparse
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
sys.path.insert(0, str(REPO / "scripts"))
import mutants  # noqa: E402

PROOFS = HERE / "proofs.tsv"
COLUMNS = ("id", "top", "filelist", "parameters")
PROOF_TIMEOUT = int(os.environ.get("MUTANT_PROOF_TIMEOUT", "1200"))


def read_proofs():
    proofs = {}
    for line in PROOFS.read_text().splitlines():
        if not line.strip() or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            raise RuntimeError(f"bad proof line {line!r}")
        proof = dict(zip(COLUMNS, fields))
        proofs[proof["id"]] = proof
    return proofs


def elaborate(root, proof, out, candidate):
    """Write one side of the comparison, flattened, from the RTL under root."""
    parameters = [] if proof["parameters"] == "-" else proof["parameters"].split(",")
    lines = [
        f"read_slang --no-implicit-memories -f {proof['filelist']} --top {proof['top']} "
        + " ".join(f"-G {value}" for value in parameters),
        f"hierarchy -top {proof['top']}",
        "proc",
        "flatten",
        "memory -nomap",
        "memory_map",
        "opt_dff -nosdff -nodffe",
        "opt_clean",
        # Tie off the words past the end of a RAM whose depth is not a power
        # of two, which the wrapper never reads but the mapped read mux holds
        "setundef -undriven -zero",
        "bmuxmap",
        "demuxmap",
        "opt_clean",
    ]
    # The checker takes word cells in the golden design and gate cells in
    # the candidate
    if candidate:
        lines += ["techmap", "opt_clean"]
    lines.append(f"write_verilog -noattr -noexpr {out}.v")
    script = out.with_suffix(".ys")
    script.write_text("\n".join(lines) + "\n")
    result = subprocess.run(["yosys", "-q", "-l", str(out.with_suffix(".log")), str(script)],
                            cwd=root, capture_output=True, text=True, timeout=PROOF_TIMEOUT)
    if result.returncode != 0:
        raise RuntimeError(f"elaboration of the {'mutant' if candidate else 'original'} failed "
                           f"(log {out.with_suffix('.log')})")


def checker(proof, work, command):
    """Prove both copies equal from reset with the equivalence checker."""
    try:
        result = subprocess.run(command + [str(work / "run"), proof["top"], str(work / "gold.v"),
                                           str(work / "gate.v"), "2",
                                           str(PROOF_TIMEOUT)],
                                capture_output=True, text=True, timeout=PROOF_TIMEOUT + 60)
    except subprocess.TimeoutExpired:
        return False, f"undecided after {PROOF_TIMEOUT} s"
    (work / "checker.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        return False, f"the checker ended with exit {result.returncode} (log {work / 'checker.log'})"
    return True, "the checker proved the copies equal from reset"


def prove(row, out, command):
    """Prove a row's mutant equal to the original; return (passed, detail)."""
    proofs = read_proofs()
    proof = proofs.get(row["id"])
    if proof is None:
        return False, f"no proof of row {row['id']} in {PROOFS.relative_to(REPO)}"
    if not command:
        return False, "no checker command given"
    work = out.resolve() / f"m{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    (work / "gate").mkdir(parents=True)

    # Plant the fault in a copy of the RTL
    shutil.copytree(REPO / "rtl", work / "gate" / "rtl")
    shutil.copytree(HERE, work / "gate" / "formal" / "mutants")
    if not mutants.apply_fault(row, work / "gate"):
        return False, "its line is gone"
    original = (REPO / row["file"]).read_text()
    if (work / "gate" / row["file"]).read_text() == original:
        return False, "the fault changed nothing"

    # Elaborate both copies and compare them
    try:
        elaborate(REPO, proof, work / "gold", False)
        elaborate(work / "gate", proof, work / "gate", True)
        return checker(proof, work, command)
    except subprocess.TimeoutExpired:
        return False, f"undecided after {PROOF_TIMEOUT} s"
    except RuntimeError as error:
        return False, str(error)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--id", required=True, help="comma-separated row ids")
    parser.add_argument("--out", default=str(REPO / "build" / "mutants" / "proofs"))
    parser.add_argument("--checker", default="", help="command that runs the equivalence checker")
    args = parser.parse_args()
    rows = {row["id"]: row for row in mutants.read_table()}
    status = 0
    for ident in args.id.split(","):
        if ident not in rows:
            print(f"proof {ident}: FAIL  no such row")
            status = 1
            continue
        start = time.monotonic()
        passed, detail = prove(rows[ident], Path(args.out), args.checker.split())
        print(f"proof {ident}: {'passed' if passed else 'FAIL'}  {detail} "
              f"({time.monotonic() - start:.0f} s)", flush=True)
        status |= not passed
    return status


if __name__ == "__main__":
    sys.exit(main())
