# ============================================================================
# rs_code.py
# RS(72,64) reference code built on galois and reedsolo
# ============================================================================

import galois
import numpy as np
import reedsolo

FIELD_POLY = 0x11D
PRIMITIVE = 2
N_FULL = 255
K_FULL = 247
LANES = 72
DATA_LANES = 64
CHECK_LANES = 8
MAX_ERASURES = 8

GF = galois.GF(2**8, irreducible_poly=FIELD_POLY, primitive_element=PRIMITIVE)
RS = galois.ReedSolomon(N_FULL, K_FULL, c=1, field=GF)
ALPHA = GF(PRIMITIVE)

reedsolo.init_tables(prim=FIELD_POLY, generator=PRIMITIVE, c_exp=8)
RS_GENERATOR = reedsolo.rs_generator_poly(CHECK_LANES, fcr=1, generator=PRIMITIVE)


# ---- Lane layout -------------------------------------------------------------
# Lane l < 64 is data byte l, the coefficient of x^(8+l). Lane l >= 64 is check
# byte l-64, the coefficient of x^(l-64). galois and reedsolo both list the
# highest power first, so a 72-symbol codeword is indexed by 71 - power.


def lane_power(lane):
    return 8 + lane if lane < DATA_LANES else lane - DATA_LANES


def lane_locator(lane):
    return ALPHA ** lane_power(lane)


def lanes_to_poly_order(lanes):
    """Our lane vector (72 ints) to a highest-power-first list."""
    coefficients = [0] * LANES
    for lane, value in enumerate(lanes):
        coefficients[LANES - 1 - lane_power(lane)] = int(value)
    return coefficients


def poly_order_to_lanes(coefficients):
    return [int(coefficients[LANES - 1 - lane_power(lane)]) for lane in range(LANES)]


# ---- Encoding ----------------------------------------------------------------


def encode_batch(data_rows):
    """data_rows: (n, 64) ints, data byte i in column i. Returns (n, 72) lanes."""
    data_rows = np.asarray(data_rows, dtype=int)
    # Message is highest power first: data byte 63 (x^71) leads.
    messages = GF(data_rows[:, ::-1])
    codewords = np.asarray(RS.encode(messages), dtype=int)
    lanes = np.zeros((data_rows.shape[0], LANES), dtype=int)
    for lane in range(LANES):
        lanes[:, lane] = codewords[:, LANES - 1 - lane_power(lane)]
    return lanes


# Column l of the parity-check matrix holds X_l^1 .. X_l^8.
CHECK_MATRIX = GF(
    [[int(ALPHA ** ((lane_power(lane) * j) % N_FULL)) for j in range(1, CHECK_LANES + 1)]
     for lane in range(LANES)]
)


def syndrome_rows(rows):
    """S1..S8 of each row of an (n, 72) lane array, as an (n, 8) int array."""
    return np.asarray(GF(np.asarray(rows, dtype=int)) @ CHECK_MATRIX, dtype=int)


def syndromes(lanes):
    return [int(value) for value in syndrome_rows([lanes])[0]]


def is_codeword(lanes):
    return not any(syndromes(lanes))


# ---- Reference decoders --------------------------------------------------------


def galois_decode(lanes):
    """Errors-only decode with galois. Returns corrected lanes or None."""
    received = GF(lanes_to_poly_order(lanes))
    decoded, count = RS.decode(received, output="codeword", errors=True)
    if count < 0:
        return None
    return poly_order_to_lanes(np.asarray(decoded, dtype=int))


def reedsolo_decode(lanes, erased_lanes):
    """Errors-and-erasures decode with reedsolo. Returns lanes or None."""
    received = bytearray(lanes_to_poly_order(lanes))
    erase_pos = [LANES - 1 - lane_power(lane) for lane in erased_lanes]
    try:
        message, check, _ = reedsolo.rs_correct_msg(
            received, CHECK_LANES, fcr=1, generator=PRIMITIVE, erase_pos=erase_pos
        )
    except reedsolo.ReedSolomonError:
        return None
    return poly_order_to_lanes(list(message) + list(check))


def within_radius(received, candidate, erased_lanes):
    """True if candidate is a codeword within 2e+f <= 8 of received."""
    if candidate is None or not is_codeword(candidate):
        return False
    erased = set(erased_lanes)
    errors = sum(
        1 for lane in range(LANES) if lane not in erased and candidate[lane] != received[lane]
    )
    return 2 * errors + len(erased) <= CHECK_LANES


# ---- Erasure-eliminated syndromes ----------------------------------------------
# Coefficients f..7 of Gamma(z) S(z), with S(z) = S1 + S2 z + ... + S8 z^7 and
# Gamma(z) the product of (1 + X z) over the erased lanes. The map from S is
# linear, so it is built once per mask as a matrix.


def elimination_matrix(erased_lanes):
    gamma = [GF(1)]
    for lane in erased_lanes:
        x = lane_locator(lane)
        gamma = [
            (gamma[j] if j < len(gamma) else GF(0)) + (x * gamma[j - 1] if j > 0 else GF(0))
            for j in range(len(gamma) + 1)
        ]
    count = len(erased_lanes)
    # Coefficient f+i of Gamma(z) S(z) takes S_(j+1) times Gamma_(f+i-j).
    matrix = np.zeros((CHECK_LANES, CHECK_LANES - count), dtype=int)
    for j in range(CHECK_LANES):
        for i in range(CHECK_LANES - count):
            degree = count + i - j
            if 0 <= degree <= count:
                matrix[j, i] = int(gamma[degree])
    return GF(matrix)


def eliminated_rows(syndrome_array, matrix):
    return np.asarray(GF(np.asarray(syndrome_array, dtype=int)) @ matrix, dtype=int)
