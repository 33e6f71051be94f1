#!/usr/bin/env python3
# ============================================================================
# run.py
# Apply each mutant to a copy and run its test
# ============================================================================
"""Runs the rows of mutants.tsv whose unit is enabled. A mutant is killed when
its test fails, including by the testbench's cycle watchdog. A mutant whose
test models do not build, or whose build and test run past the wall-clock
limit, is not a kill and is reported as such, and the run fails.
"""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
WORK = ROOT / "build" / "mutants"

# Rough build and run cost of each test, in models built. The costly rows
# start first so that the pool does not end on one long row, and the report
# keeps the order of the table. A test not listed counts as one.
TEST_COST = {
    "test-sched": 6,
    "test-chan": 4,
    "test-ecc": 4,
    "test-regs": 2,
    "test-qos": 2,
    "test-bank": 2,
}


def load_rows(units, idents=()):
    lines = TABLE.read_text().splitlines()
    names = lines[0].split("\t")
    rows = [dict(zip(names, line.split("\t"))) for line in lines[1:] if line]
    missing = set(idents) - {row["id"] for row in rows}
    if missing:
        sys.exit(f"FAIL: no mutant rows {' '.join(sorted(missing))}")
    return [row for row in rows
            if (not units or row["unit"] in units) and (not idents or row["id"] in idents)]


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(ROOT, target, ignore=shutil.ignore_patterns("build", ".git"))


def apply_row(row, target):
    """Applies one row to the copy at target. Returns False when its line is gone."""
    path = target / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        # The line may have moved since the draw. It is found again only
        # where its text is unique in the file.
        matches = [number for number, text in enumerate(lines) if row["old"] in text]
        if len(matches) != 1:
            return False
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return True


def run_one(row, timeout, work):
    target = work / row["id"]
    copy_tree(target)
    if not apply_row(row, target):
        return row["id"], "line-gone", ""

    # The copy compiles through the ccache of the working tree, so only the
    # C++ files that the mutant changes are compiled again
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    env.setdefault("CCACHE_BASEDIR", str(ROOT))
    deadline = time.monotonic() + timeout

    def make(*goals, dry=False):
        command = ["make", "--no-print-directory", *(["-n"] if dry else []), *goals]
        return subprocess.run(command, cwd=target, capture_output=True, text=True, env=env,
                              timeout=max(1, deadline - time.monotonic()))

    # The test's own models are built first, so that a build error is told
    # from a kill. The test must then build nothing more.
    try:
        build = make(f"mutant-models-{row['test']}")
        if build.returncode != 0:
            return row["id"], "no-build", (build.stdout + build.stderr)[-2000:]
        dry = make(row["test"], dry=True)
        if dry.returncode != 0 or re.search(r"^\s*(\S*/)?verilator\s", dry.stdout, re.MULTILINE):
            return row["id"], "models-incomplete", (dry.stdout + dry.stderr)[-2000:]
        test = make(row["test"])
    except subprocess.TimeoutExpired:
        return row["id"], "timeout", ""
    if test.returncode != 0:
        return row["id"], "killed", ""
    return row["id"], "survived", test.stdout[-2000:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--rows", nargs="*", default=[], help="row ids to run, all by default")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--work", type=Path, default=WORK)
    parser.add_argument("--known-survivors", nargs="*", default=[],
                        help="rows that survive at this revision, each a known issue")
    parser.add_argument("--equivalent", nargs="*", default=[],
                        help="rows that make mutants-equiv proves equivalent")
    args = parser.parse_args()

    rows = load_rows(args.units, args.rows)
    if not rows:
        sys.exit("FAIL: no mutant rows selected")
    work = args.work.resolve()
    work.mkdir(parents=True, exist_ok=True)
    order = sorted(rows, key=lambda row: -TEST_COST.get(row["test"], 1))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        done = list(pool.map(lambda row: run_one(row, args.timeout, work), order))
    by_id = {result[0]: result for result in done}
    results = [by_id[row["id"]] for row in rows]

    failed = False
    for (ident, outcome, detail), row in zip(results, rows):
        known = outcome == "survived" and ident in args.known_survivors
        equivalent = outcome == "survived" and ident in args.equivalent
        note = " (known issue)" if known else " (proved equivalent)" if equivalent else ""
        print(f"{ident}\t{row['unit']}\t{row['kind']}\t{row['test']}\t{outcome}{note}")
        if outcome == "killed" and ident in args.known_survivors:
            print(f"NOTE: {ident} is listed as a known survivor but was killed")
        # A test that fails on a mutant proved equivalent contradicts the proof
        if outcome == "killed" and ident in args.equivalent:
            print(f"ERROR: {ident} is proved equivalent but its test failed")
            failed = True
        if outcome != "killed" and not known and not equivalent:
            failed = True
            if detail:
                print(detail)
    killed = sum(1 for _, outcome, _ in results if outcome == "killed")
    print(f"{killed} of {len(results)} mutants killed")
    if failed:
        print("FAIL: mutants")
        sys.exit(1)
    print("PASS: mutants")


if __name__ == "__main__":
    main()
