#!/usr/bin/env python3
# ============================================================================
# equiv.py
# Prove mutants equivalent to the original RTL
# ============================================================================
"""Runs the proof dv/mutants/equiv/<id>.eqy (eqy) or <id>.sby (sby) of each
named row. The original RTL is copied to <work>/<id>/gold and the mutated RTL
to <work>/<id>/gate, next to the proof files. A row passes only when the tool
ends with PASS. FAIL, UNKNOWN, TIMEOUT, ERROR, a missing proof file, a line
that is gone or a tool that does not run fail the target.
"""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

from run import ROOT, load_rows, apply_row

PROOFS = Path(__file__).resolve().parent / "equiv"


def prepare(row, target):
    if target.exists():
        shutil.rmtree(target)
    for side in ("gold", "gate"):
        shutil.copytree(ROOT / "rtl", target / side / "rtl")
    if not apply_row(row, target / "gate"):
        return False
    for proof in PROOFS.glob(f"{row['id']}[._]*"):
        shutil.copy(proof, target / proof.name)
    return True


def prove(row, target, timeout):
    eqy = target / f"{row['id']}.eqy"
    sby = target / f"{row['id']}.sby"
    if eqy.exists():
        command = ["eqy", "-f", "-j", "2", eqy.name]
    elif sby.exists():
        command = ["sby", "-f", sby.name]
    else:
        return "no-proof"
    try:
        result = subprocess.run(command, cwd=target, capture_output=True, text=True,
                                timeout=timeout)
    except FileNotFoundError:
        return "no-tool"
    except subprocess.TimeoutExpired:
        return "timeout"
    (target / "proof.log").write_text(result.stdout + result.stderr)
    # Both tools end their log with "DONE (<status>, rc=<n>)"
    done = [line for line in result.stdout.splitlines() if " DONE (" in line]
    if not done:
        return "error"
    status = done[-1].split(" DONE (", 1)[1].split(",", 1)[0]
    if status == "PASS" and result.returncode == 0:
        return "proved"
    return status.lower()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rows", nargs="+", required=True, help="rows to prove equivalent")
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    table = {row["id"]: row for row in load_rows([])}
    failed = False
    proved = 0
    selected = 0
    for ident in args.rows:
        row = table.get(ident)
        if row is None:
            print(f"{ident}\tnot in mutants.tsv")
            failed = True
            continue
        if args.units and row["unit"] not in args.units:
            continue
        selected += 1
        target = args.work.resolve() / ident
        outcome = prove(row, target, args.timeout) if prepare(row, target) else "line-gone"
        print(f"{ident}\t{row['unit']}\t{row['file']}\t{outcome}", flush=True)
        if outcome == "proved":
            proved += 1
        else:
            failed = True
            print(f"  see {target}")
    print(f"{proved} of {selected} equivalence proofs passed")
    if failed:
        print("FAIL: mutants-equiv")
        sys.exit(1)
    print("PASS: mutants-equiv")


if __name__ == "__main__":
    main()
