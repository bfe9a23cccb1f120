"""Locally repairable codes: row supports, the repair plan and its singular check."""

import numpy as np

from .check import galois_field
from .stripe import gf_inv

SHARDS = 20
OK = "OK"
UNRECOVERABLE = "UNRECOVERABLE"
SINGULAR = "SINGULAR"


def gf():
    return galois_field()


def bits(value):
    return [index for index in range(SHARDS) if value >> index & 1]


def supports(coef, k):
    """Bit j of row r is set when data shard j < k has a non-zero coefficient in row r."""
    return [sum(1 << j for j in range(k) if j < len(row) and row[j]) for row in coef]


def plan(k, m, l, support, erased):
    """Parity rows and survivor set that rebuild the data shards of erased."""
    data_mask = (1 << k) - 1
    lost = erased & data_mask
    usable = [r for r in range(m) if not erased >> (k + r) & 1]

    # step 1: local rows that hold exactly one erased data shard
    repairs = []
    repaired = 0
    for r in range(l):
        if r not in usable:
            continue
        held = support[r] & lost
        if held and not held & (held - 1) and not held & repaired:
            repairs.append((r, held.bit_length() - 1))
            repaired |= held
    rows = sum(1 << r for r, _ in repairs)

    # step 2: global rows, then local rows, that hold a leftover shard
    leftover = lost & ~repaired
    need = bin(leftover).count("1")
    order = list(range(l, m)) + list(range(l))
    for r in order:
        if need == 0:
            break
        if r in usable and not rows >> r & 1 and support[r] & leftover:
            rows |= 1 << r
            need -= 1
    if need:
        return {"outcome": UNRECOVERABLE, "rows": 0, "repairs": [], "survivors": 0}

    # step 3: chosen parity shards and the data shards their rows read
    read = 0
    for r in bits(rows):
        read |= support[r]
    survivors = (read & data_mask & ~erased) | (rows << k)
    return {"outcome": OK, "rows": rows, "repairs": repairs, "survivors": survivors}


def system(coef, k, erased, rows):
    """The e-by-e matrix c(r_t, j_u) of the chosen rows in index order and the erased shards."""
    lost = bits(erased & ((1 << k) - 1))
    return [[coef[r][j] for j in lost] for r in bits(rows)]


def singular(coef, k, erased, rows):
    """The chosen rows cannot be solved for the erased data shards."""
    matrix = system(coef, k, erased, rows)
    if not matrix:
        return False
    field = gf()
    return np.linalg.matrix_rank(field(np.array(matrix, dtype=np.uint8))) < len(matrix)


def outcome(coef, k, m, l, erased):
    """Plan of a profile's coefficient matrix, SINGULAR when its chosen rows have no inverse."""
    result = plan(k, m, l, supports(coef[:m], k), erased)
    if result["outcome"] == OK and singular(coef, k, erased, result["rows"]):
        result = dict(result, outcome=SINGULAR)
    return result


def lrc_matrix(k, m, l):
    """Test profile: local rows of ones over l equal groups, Cauchy global rows.

    Global row g = r - l has c(r, j) = 1 / ((k + g) ^ j), the rows of the Cauchy RS(k, m - l)
    profile.
    """
    if l and k % l:
        raise ValueError(f"{k} data shards do not split into {l} groups")
    size = k // l if l else 0
    rows = []
    for r in range(l):
        rows.append([int(r * size <= j < (r + 1) * size) for j in range(k)])
    for g in range(m - l):
        rows.append([gf_inv((k + g) ^ j) for j in range(k)])
    return rows
