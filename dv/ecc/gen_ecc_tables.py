#!/usr/bin/env python3
# ============================================================================
# gen_ecc_tables.py
# Chooses the poison pattern and writes the ECC constant tables
# ============================================================================
"""Writes the generated block of rtl/ecc/stk_ecc_pkg.sv, or checks it.

The poison pattern P sits in the check bytes of a word whose data bytes are
zero. The code is a generalized Reed-Solomon code: every codeword, divided
lane by lane by a fixed column multiplier, is the evaluation of a polynomial
of degree below 64 at the 72 lane locators. A word whose quotient is a
polynomial of degree exactly 64 therefore differs from every codeword in at
least 72 - 64 = 8 lanes, which is the covering radius of the code. The script
builds that word, proves the two degree facts by interpolation, and emits it.
"""

import argparse
import pathlib
import sys

import galois
import numpy as np

from rs_code import (
    ALPHA,
    CHECK_LANES,
    DATA_LANES,
    GF,
    LANES,
    encode_batch,
    lane_locator,
    syndromes,
)

ROOT = pathlib.Path(__file__).resolve().parents[2]
PACKAGE = ROOT / "rtl" / "ecc" / "stk_ecc_pkg.sv"
BEGIN_MARK = "// ---- Generated tables"
END_MARK = "// ---- End of generated tables"


# ---- Poison pattern ------------------------------------------------------------


def column_multipliers():
    locators = [lane_locator(lane) for lane in range(LANES)]
    result = []
    for lane, x in enumerate(locators):
        product = GF(int(x))
        for other, y in enumerate(locators):
            if other != lane:
                product *= x - y
        result.append(product**-1)
    return locators, result


def interpolated_degree(locators, multipliers, lanes):
    x = GF([int(value) for value in locators])
    y = GF([int(value) for value in lanes]) / GF([int(value) for value in multipliers])
    return galois.lagrange_poly(x, y).degree


def choose_poison(prove=True):
    locators, multipliers = column_multipliers()

    # Codewords interpolate below degree 64 (checked on the systematic basis).
    if prove:
        for row in encode_batch(np.eye(DATA_LANES, dtype=int)):
            degree = interpolated_degree(locators, multipliers, row)
            if degree >= DATA_LANES:
                sys.exit(f"FAIL: basis codeword interpolates to degree {degree}")

    # Deep hole: the multiplier times prod over data locators (x - D).
    data_locators = locators[:DATA_LANES]
    word = []
    for lane in range(LANES):
        value = GF(int(multipliers[lane]))
        for d in data_locators:
            value *= locators[lane] - d
        word.append(int(value))
    if any(word[:DATA_LANES]) or not all(word[DATA_LANES:]):
        sys.exit("FAIL: poison word has the wrong support")
    if prove:
        degree = interpolated_degree(locators, multipliers, word)
        if degree != DATA_LANES:
            sys.exit(f"FAIL: poison word interpolates to degree {degree}, not 64")

    # Every nonzero multiple is equally far from the code. Scale it so that
    # S1..S7 are zero and S8 is one.
    check = word[DATA_LANES:]
    scale = GF(syndromes(word)[CHECK_LANES - 1]) ** -1
    check = [int(GF(value) * scale) for value in check]
    poison_syndrome = syndromes([0] * DATA_LANES + check)
    if poison_syndrome != [0] * (CHECK_LANES - 1) + [1]:
        sys.exit(f"FAIL: unexpected poison syndrome {poison_syndrome}")
    return check, poison_syndrome


# ---- Table text ------------------------------------------------------------------


def byte_rows(values, per_row, indent):
    rows = []
    for start in range(0, len(values), per_row):
        chunk = ", ".join(f"8'h{value:02X}" for value in values[start : start + per_row])
        rows.append(indent + chunk)
    return ",\n".join(rows)


def table_text(prove=True):
    check, poison_syndrome = choose_poison(prove)
    exp_table = [int(ALPHA**power) for power in range(255)]
    inv_table = [0] + [int(GF(value) ** -1) for value in range(1, 256)]
    basis = encode_batch(np.eye(DATA_LANES, dtype=int))
    indent = "      "

    lines = []
    lines.append(f"  {BEGIN_MARK} " + "-" * (76 - len(BEGIN_MARK) - 3))
    lines.append("  // Written by dv/ecc/gen_ecc_tables.py from galois. Do not edit by hand.")
    lines.append("  // verilog_format: off")
    lines.append("")
    lines.append("  // alpha^n for n = 0..254")
    lines.append("  localparam gf_t GF_EXP[GF_ORDER] = '{")
    lines.append(byte_rows(exp_table, 8, indent))
    lines.append("  };")
    lines.append("")
    lines.append("  // Multiplicative inverse, with 0 mapped to 0")
    lines.append("  localparam gf_t GF_INV[GF_SIZE] = '{")
    lines.append(byte_rows(inv_table, 8, indent))
    lines.append("  };")
    lines.append("")
    lines.append("  // Check byte j of the codeword whose only nonzero data byte is i = 1")
    lines.append("  localparam gf_t ENC_COEF[DATA_LANES][CHECK_LANES] = '{")
    rows = []
    for data_lane in range(DATA_LANES):
        values = [int(basis[data_lane, DATA_LANES + j]) for j in range(CHECK_LANES)]
        rows.append(indent + "'{" + ", ".join(f"8'h{v:02X}" for v in values) + "}")
    lines.append(",\n".join(rows))
    lines.append("  };")
    lines.append("")
    lines.append("  // Poison pattern, exactly 8 lanes from every codeword, and its S1..S8,")
    lines.append("  // listed from index 7 down to index 0")
    lines.append("  localparam gf_syndrome_t POISON_CHECK = {")
    lines.append(byte_rows(check[::-1], 8, indent))
    lines.append("  };")
    lines.append("  localparam gf_syndrome_t POISON_SYNDROME = {")
    lines.append(byte_rows(poison_syndrome[::-1], 8, indent))
    lines.append("  };")
    lines.append("")
    lines.append("  // verilog_format: on")
    lines.append(f"  {END_MARK} " + "-" * (76 - len(END_MARK) - 3))
    return "\n".join(lines) + "\n", check


def splice(text, block):
    lines = text.splitlines(keepends=True)
    begin = next(i for i, line in enumerate(lines) if BEGIN_MARK in line)
    end = next(i for i, line in enumerate(lines) if END_MARK in line)
    return "".join(lines[:begin]) + block + "".join(lines[end + 1 :])


def check_package(prove=True):
    """Returns (ok, poison check bytes)."""
    block, check = table_text(prove)
    text = PACKAGE.read_text()
    return splice(text, block) == text, check


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true", help="compare, do not write")
    args = parser.parse_args()
    if args.check:
        ok, _ = check_package()
        print("PASS: ECC tables match" if ok else "FAIL: ECC tables differ from generator")
        return 0 if ok else 1
    block, check = table_text()
    PACKAGE.write_text(splice(PACKAGE.read_text(), block))
    print("poison check bytes:", " ".join(f"{value:02X}" for value in check))
    return 0


if __name__ == "__main__":
    sys.exit(main())
