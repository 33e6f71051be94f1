#!/usr/bin/env python3
# ============================================================================
# draw.py
# Draw mutant lines with shuf and pick their faults
# ============================================================================
"""Appends rows to mutants.tsv. Existing rows are never changed or redrawn.

Candidate lines are RTL statements of the named units that at least one
operator of OPERATORS applies to. The candidates are shuffled once by shuf
with a fixed random source, and the first lines of each kind (control or data)
not already in the table are taken. The fault of a line is the first
applicable operator in OPERATORS order.
"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
HEADER = "id\tunit\tkind\tfile\tline\told\tnew\ttest\n"

# ---- Fault operators ---------------------------------------------------------
# Each is (name, pattern, replacement), applied to the first match in the line.
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("xor-to-or", r"(?<=\s)\^(?=\s)", "|"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|grant|state|enable|pending|hold|credit|empty|full|"
    r"count|ptr|busy|done|urgent|open|hit|dep|age|free|pop|push|req|ack|last)\w*",
    re.IGNORECASE,
)


def candidate_lines(units):
    rows = []
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            in_assert = False
            for number, text in enumerate(path.read_text().splitlines(), 1):
                stripped = text.strip()
                if "ifndef SYNTHESIS" in stripped:
                    in_assert = True
                if in_assert:
                    if stripped.startswith("`endif"):
                        in_assert = False
                    continue
                if not stripped or stripped.startswith("//"):
                    continue
                if re.match(r"(module|input|output|parameter|localparam|import|typedef)\b",
                            stripped):
                    continue
                code = stripped.split("//")[0]
                for name, pattern, replacement in OPERATORS:
                    if re.search(pattern, code):
                        kind = "control" if CONTROL_WORDS.search(code) else "data"
                        new_code = re.sub(pattern, replacement, code, count=1)
                        old = text.split("//")[0].rstrip()
                        new = old.replace(code, new_code, 1)
                        rel = path.relative_to(ROOT).as_posix()
                        rows.append((unit, kind, rel, number, old, new, name))
                        break
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--control", type=int, required=True)
    parser.add_argument("--data", type=int, required=True)
    parser.add_argument("--test", nargs="+", required=True,
                        help="unit=make-target pairs naming each unit's test")
    args = parser.parse_args()
    tests = dict(item.split("=", 1) for item in args.test)

    if not TABLE.exists():
        TABLE.write_text(HEADER)
    existing = TABLE.read_text().splitlines()[1:]
    taken = {(row.split("\t")[3], row.split("\t")[4]) for row in existing if row}
    next_id = max((int(row.split("\t")[0][1:]) for row in existing if row), default=0) + 1

    rows = candidate_lines(args.units)
    keys = "\n".join(f"{index}" for index in range(len(rows))) + "\n"
    source = Path(__file__).resolve()
    shuffled = subprocess.run(["shuf", f"--random-source={source}"], input=keys,
                              capture_output=True, text=True, check=True).stdout.split()

    want = {"control": args.control, "data": args.data}
    picked = []
    for index in shuffled:
        unit, kind, rel, number, old, new, name = rows[int(index)]
        if want[kind] == 0 or (rel, str(number)) in taken:
            continue
        want[kind] -= 1
        picked.append((unit, kind, rel, number, old, new, tests[unit]))
    if any(want.values()):
        sys.exit(f"not enough candidate lines: {want}")

    with TABLE.open("a") as table:
        for unit, kind, rel, number, old, new, test in picked:
            table.write(f"m{next_id:02d}\t{unit}\t{kind}\t{rel}\t{number}\t"
                        f"{old.strip()}\t{new.strip()}\t{test}\n")
            next_id += 1
    print(f"added {len(picked)} rows to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
