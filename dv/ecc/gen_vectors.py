#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# ECC testbench vectors with galois and reedsolo expectations
# ============================================================================
"""Writes encoder and decoder vectors for the stk_ecc testbench.

Every expected word, corrected data and status comes from galois or reedsolo,
never from the RTL.
"""

import argparse
import random
import sys
import time

import numpy as np

import gen_ecc_tables
from rs_code import (
    CHECK_LANES,
    DATA_LANES,
    GF,
    LANES,
    MAX_ERASURES,
    eliminated_rows,
    elimination_matrix,
    encode_batch,
    galois_decode,
    reedsolo_decode,
    syndrome_rows,
    syndromes,
    within_radius,
)

CLEAN, CORRECTED, UNCORRECTABLE, POISON = range(4)
CLASS_NAMES = ["clean", "corrected", "uncorrectable", "poison"]

# Vector kinds, one letter each in the file
KIND_CORRECTABLE = "c"  # 2e + f <= 8
KIND_BEYOND = "b"  # 2e + f > 8
KIND_POISON = "p"  # poisoned line, e = 0, any f
KIND_POISON_REGION = "r"  # poisoned line, e >= 1, 2e + f <= 7
KIND_POISON_OUTSIDE = "o"  # poisoned line, e >= 1, 2e + f >= 8
KIND_DEGREE = "d"  # S = (s, 0, ..., 0) plus one error


class Generator:
    def __init__(self, seed, scale, poison_check):
        self.rng = random.Random(seed)
        self.scale = scale
        self.poison_word = [0] * DATA_LANES + list(poison_check)
        self.groups = []
        self.galois_checked = 0
        self.galois_budget = 150 * scale
        self.reedsolo_checked = 0

    # ---- Building blocks ---------------------------------------------------------

    def random_data(self, count):
        return np.array(
            [[self.rng.randrange(256) for _ in range(DATA_LANES)] for _ in range(count)], dtype=int
        )

    def codewords(self, count):
        return [list(map(int, row)) for row in encode_batch(self.random_data(count))]

    def corrupt(self, codeword, erased, error_count, erased_mode):
        """Adds error_count nonzero errors outside erased and fills erased lanes."""
        received = list(codeword)
        free = [lane for lane in range(LANES) if lane not in erased]
        for lane in self.rng.sample(free, error_count):
            received[lane] ^= self.rng.randrange(1, 256)
        for lane in erased:
            if erased_mode == "random" or (erased_mode == "mixed" and self.rng.random() < 0.5):
                received[lane] ^= self.rng.randrange(256)
        return received

    def group_sizes(self, total):
        sizes = []
        while total > 0:
            size = min(total, self.rng.randint(1, 24))
            sizes.append(size)
            total -= size
        return sizes

    def reference_decode(self, received, erased, always_galois=False):
        """Candidate codeword from reedsolo, checked by galois at f = 0.

        galois decodes slowly, so it sees the first galois_budget words at
        f = 0 and every poisoned or degree-case word at f = 0.
        """
        second = reedsolo_decode(received, erased)
        self.reedsolo_checked += 1
        if erased or (self.galois_checked >= self.galois_budget and not always_galois):
            return second
        candidate = galois_decode(received)
        self.galois_checked += 1
        if candidate != second:
            sys.exit("FAIL: galois and reedsolo disagree on a vector")
        return candidate

    # ---- Expected outcome ----------------------------------------------------------
    # CLEAN when S is zero, POISON when the erasure-eliminated syndromes equal
    # those of P (f <= 7), CORRECTED when the reference decoder finds a
    # codeword within 2e + f <= 8, and UNCORRECTABLE otherwise.

    def add_group(self, kind, erased, rows, counts, originals=None):
        always_galois = kind in (
            KIND_POISON, KIND_POISON_REGION, KIND_POISON_OUTSIDE, KIND_DEGREE
        )
        syndrome_array = syndrome_rows(rows)
        matrix = elimination_matrix(erased)
        poison_terms = eliminated_rows(syndrome_rows([self.poison_word]), matrix)[0]
        eliminated = eliminated_rows(syndrome_array, matrix)
        items = []
        for index, received in enumerate(rows):
            if not syndrome_array[index].any():
                expected = (CLEAN, received[:DATA_LANES], 0)
            elif len(erased) < MAX_ERASURES and np.array_equal(eliminated[index], poison_terms):
                expected = (POISON, received[:DATA_LANES], 0)
                # A recognized poisoned word must not decode in the references either.
                if always_galois:
                    candidate = self.reference_decode(received, erased, always_galois)
                    if within_radius(received, candidate, erased):
                        sys.exit("FAIL: a poisoned word decodes in the references")
            else:
                if originals is not None:
                    candidate = originals[index]
                else:
                    candidate = self.reference_decode(received, erased, always_galois)
                if within_radius(received, candidate, erased):
                    errors = sum(
                        1
                        for lane in range(LANES)
                        if lane not in erased and candidate[lane] != received[lane]
                    )
                    expected = (CORRECTED, candidate[:DATA_LANES], errors)
                else:
                    expected = (UNCORRECTABLE, received[:DATA_LANES], 0)
            items.append(
                {
                    "kind": kind,
                    "e": counts[index],
                    "word": received,
                    "data": expected[1],
                    "class": expected[0],
                    "errors": expected[2],
                }
            )
        self.groups.append((erased, items))
        return items

    # ---- Correctable sweep ---------------------------------------------------------
    # Every (e, f) with 2e + f <= 8. Expected data is the encoder input, and a
    # sample is decoded by reedsolo (and galois at f = 0) as a second check.

    def correctable(self):
        for f in range(MAX_ERASURES + 1):
            for e in range((CHECK_LANES - f) // 2 + 1):
                for size in self.group_sizes(240 * self.scale):
                    erased = self.rng.sample(range(LANES), f)
                    codewords = self.codewords(size)
                    mode = self.rng.choice(["random", "zero", "mixed"])
                    rows = [self.corrupt(codeword, erased, e, mode) for codeword in codewords]
                    for received, codeword in zip(rows, codewords):
                        if self.rng.random() < 0.05:
                            if self.reference_decode(received, erased) != codeword:
                                sys.exit(f"FAIL: references do not decode e={e} f={f}")
                    self.add_group(KIND_CORRECTABLE, erased, rows, [e] * size, codewords)

    # ---- Beyond capacity -----------------------------------------------------------

    def beyond(self):
        for size in self.group_sizes(1500 * self.scale):
            f = self.rng.choice([0, 0, 0] + list(range(1, MAX_ERASURES + 1)))
            low = (CHECK_LANES - f) // 2 + 1
            erased = self.rng.sample(range(LANES), f)
            counts = [self.rng.randint(low, low + 6) for _ in range(size)]
            rows = [
                self.corrupt(codeword, erased, e, "random")
                for codeword, e in zip(self.codewords(size), counts)
            ]
            self.add_group(KIND_BEYOND, erased, rows, counts)

    # ---- Poison ----------------------------------------------------------------------

    def poisoned(self, codeword):
        return codeword[:DATA_LANES] + [
            codeword[DATA_LANES + j] ^ self.poison_word[DATA_LANES + j] for j in range(CHECK_LANES)
        ]

    def poison_group(self, kind, e, f, size):
        erased = self.rng.sample(range(LANES), f)
        rows = [
            self.corrupt(self.poisoned(codeword), erased, e, "random")
            for codeword in self.codewords(size)
        ]
        return self.add_group(kind, erased, rows, [e] * size)

    def poison(self):
        """Poisoned lines with no channel error and random erased-lane values."""
        for f in range(MAX_ERASURES + 1):
            for size in self.group_sizes(40 * self.scale):
                for item in self.poison_group(KIND_POISON, 0, f, size):
                    if f < MAX_ERASURES and item["class"] != POISON:
                        sys.exit(f"FAIL: poisoned line at f={f} is not recognized")

    def poison_errors(self):
        """Poisoned lines with channel errors, inside and outside 2e + f <= 7."""
        for f in range(MAX_ERASURES):
            for e in range(1, 6):
                inside = 2 * e + f <= CHECK_LANES - 1
                kind = KIND_POISON_REGION if inside else KIND_POISON_OUTSIDE
                for size in self.group_sizes((40 if inside else 12) * self.scale):
                    for item in self.poison_group(kind, e, f, size):
                        if inside and item["class"] != UNCORRECTABLE:
                            sys.exit(f"FAIL: poison region broken at e={e} f={f}")

    # ---- Degree against length -------------------------------------------------------
    # Check bytes Q with S = (s, 0, ..., 0), plus one error Y at X, give
    # S1 = s + Y X and Sj = Y X^j. BM ends with locator 1 + X z and length 2.

    def degree_case(self):
        vandermonde = GF(
            [[int(GF(2) ** ((i * j) % 255)) for j in range(CHECK_LANES)] for i in range(1, 9)]
        )
        rows = []
        for _ in range(24 * self.scale):
            s = self.rng.randrange(1, 256)
            target = GF([s] + [0] * (CHECK_LANES - 1))
            pattern = [0] * DATA_LANES + [int(v) for v in np.linalg.solve(vandermonde, target)]
            if syndromes(pattern) != [s] + [0] * (CHECK_LANES - 1):
                sys.exit("FAIL: degree case pattern has the wrong syndrome")
            received = [a ^ b for a, b in zip(self.codewords(1)[0], pattern)]
            received[self.rng.randrange(LANES)] ^= self.rng.randrange(1, 256)
            rows.append(received)
        for item in self.add_group(KIND_DEGREE, [], rows, [1] * len(rows)):
            if item["class"] != UNCORRECTABLE:
                sys.exit("FAIL: degree case is not uncorrectable in the references")


# ---- Output --------------------------------------------------------------------------


def hex_lanes(lanes):
    return "".join(f"{int(value):02x}" for value in reversed(lanes))


def hex_mask(erased):
    mask = 0
    for lane in erased:
        mask |= 1 << lane
    return f"{mask:018x}"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scale", type=int, default=1, help="vector count multiplier")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    started = time.time()

    # The interpolation proof of P runs in gen_ecc_tables.py itself.
    tables_ok, poison_check = gen_ecc_tables.check_package(prove=False)
    if not tables_ok:
        print("FAIL: rtl/ecc/stk_ecc_pkg.sv tables differ from dv/ecc/gen_ecc_tables.py")
        return 1

    gen = Generator(args.seed, args.scale, poison_check)
    gen.correctable()
    gen.beyond()
    gen.poison()
    gen.poison_errors()
    gen.degree_case()

    # Groups are shuffled so that masks and kinds interleave.
    gen.rng.shuffle(gen.groups)

    # Encoder vectors: the galois codeword, with P in the check bytes if poisoned.
    encoder_count = 2000 * args.scale
    codewords = encode_batch(gen.random_data(encoder_count))
    if syndrome_rows(codewords).any():
        sys.exit("FAIL: galois produced a word with nonzero syndromes")
    poison_flags = [gen.rng.random() < 0.25 for _ in range(encoder_count)]

    index = 0
    counts = {}
    with open(args.out, "w") as out:
        for erased, items in gen.groups:
            for item in items:
                out.write(
                    f"D {index} {item['kind']} {item['e']} {len(erased)} {hex_mask(erased)} "
                    f"{hex_lanes(item['word'])} {hex_lanes(item['data'])} {item['class']} "
                    f"{item['errors']} {len(erased)} {int(item['errors'] > 0)}\n"
                )
                key = (item["kind"], item["class"])
                counts[key] = counts.get(key, 0) + 1
                index += 1
        for row in range(encoder_count):
            lanes = [int(v) for v in codewords[row]]
            if poison_flags[row]:
                lanes = gen.poisoned(lanes)
            out.write(
                f"E {row} {int(poison_flags[row])} {hex_lanes(lanes[:DATA_LANES])} "
                f"{hex_lanes(lanes)}\n"
            )

    print(f"gen_vectors: seed {args.seed}, {index} decoder and {encoder_count} encoder vectors")
    for (kind, status), count in sorted(counts.items()):
        print(f"gen_vectors:   kind {kind} expected {CLASS_NAMES[status]:13s} {count}")
    print(
        f"gen_vectors: {gen.galois_checked} galois and {gen.reedsolo_checked} reedsolo "
        f"decodes, {time.time() - started:.1f} s"
    )
    return 0


if __name__ == "__main__":
    sys.exit(main())
