# ============================================================================
# osd_vectors.py : GF(2) reference and vectors of local systems
# ============================================================================

import argparse
import math
import sys

import galois
import numpy as np

from dv.model import codes

GF2 = galois.GF(2)
COLUMNS = 64
KINDS = ("consistent", "inconsistent", "deficient", "zero_rows")


# ============================================================================
# Reference reduction, written apart from the model's elimination
# ============================================================================


def matrix_of(rows, width):
    """Rows given as column masks, as a GF(2) matrix of width columns."""
    bits = [[(row >> column) & 1 for column in range(width)] for row in rows]
    return GF2(np.array(bits, dtype=np.uint8).reshape(len(rows), width))


def rank(matrix):
    if matrix.shape[0] == 0 or matrix.shape[1] == 0:
        return 0
    return int(np.linalg.matrix_rank(matrix))


def rank_pivots(rows, width):
    """Column j is a pivot when rank(A[:, :j + 1]) > rank(A[:, :j])."""
    matrix = matrix_of(rows, width)
    ranks = [rank(matrix[:, :j]) for j in range(width + 1)]
    return [j for j in range(width) if ranks[j + 1] > ranks[j]]


def echelon_pivots(rows, width):
    """Leading columns of the reduced row echelon form, which are the rank pivots."""
    if not rows or not width:
        return []
    reduced = np.asarray(matrix_of(rows, width).row_reduce(), dtype=np.uint8)
    return [int(np.argmax(row)) for row in reduced if row.any()]


def consistent(rows, rhs, width):
    """The system has a solution when rank([A | r]) equals rank(A)."""
    matrix = matrix_of(rows, width)
    augmented = GF2(np.hstack([np.asarray(matrix, dtype=np.uint8),
                               np.array(rhs, dtype=np.uint8).reshape(len(rows), 1)]))
    return rank(augmented) == rank(matrix)


def echelon_reference(rows, rhs, width):
    """(pivots, consistent) from one reduced echelon form of [A | r].

    The system is inconsistent when a row leads in the r column.
    """
    if not rows:
        return [], True
    augmented = np.hstack([np.asarray(matrix_of(rows, width), dtype=np.uint8),
                           np.array(rhs, dtype=np.uint8).reshape(-1, 1)])
    leads = [int(np.argmax(row)) for row in np.asarray(GF2(augmented).row_reduce(), dtype=np.uint8) if row.any()]
    return [lead for lead in leads if lead < width], width not in leads


def solve(rows, rhs, width, pivots, free_columns):
    """OSD-0 and the solution with d_t = 1 for every t of free_columns, other free bits 0, as masks.

    One reduced echelon form of [A_P | r | A_t ...] gives them all, because
    A_P has full column rank and every free column lies in its span.
    """
    matrix = np.asarray(matrix_of(rows, width), dtype=np.uint8)
    right = np.hstack([np.array(rhs, dtype=np.uint8).reshape(-1, 1), matrix[:, free_columns]])
    if not pivots:
        if right.any():
            raise ValueError("the system has no solution")
        return [0] + [1 << column for column in free_columns]
    reduced = np.asarray(GF2(np.hstack([matrix[:, pivots], right])).row_reduce(), dtype=np.uint8)
    if reduced[len(pivots):].any():
        raise ValueError("the system has no solution")
    base = sum(int(reduced[index, len(pivots)]) << pivot for index, pivot in enumerate(pivots))
    solutions = [base]
    for offset, column in enumerate(free_columns):
        shift = sum(int(reduced[index, len(pivots) + 1 + offset]) << pivot for index, pivot in enumerate(pivots))
        solutions.append(base ^ shift | 1 << column)
    return solutions


def solves(rows, rhs, solution):
    return all(bin(row & solution).count("1") % 2 == bit for row, bit in zip(rows, rhs))


def metric(solution, prior, flipped):
    """dw: -lambda on columns whose bit of e is set, +lambda on the others, summed exactly."""
    terms = [-prior[j] if flipped[j] else prior[j] for j in range(len(prior)) if solution >> j & 1]
    if all(isinstance(term, (int, np.integer)) for term in terms):
        return sum(int(term) for term in terms)
    return math.fsum(terms)


def choose(rows, rhs, width, prior, flipped, cs_order, pivots=None):
    """Every candidate by brute force and the index of the chosen one (smallest dw, earlier on a tie).

    Candidate 0 is OSD-0 and candidate i the order-1 candidate of the
    i-th free column. Returns (candidates, metrics, chosen).
    """
    pivots = echelon_pivots(rows, width) if pivots is None else pivots
    free = [j for j in range(width) if j not in pivots][:cs_order]
    candidates = solve(rows, rhs, width, pivots, free)
    metrics = [metric(candidate, prior, flipped) for candidate in candidates]
    best = min(metrics)
    return candidates, metrics, metrics.index(best)


# ============================================================================
# Random local systems
# ============================================================================


def random_mask(rng, width, density):
    bits = rng.random(width) < density
    return sum(1 << j for j in np.nonzero(bits)[0].tolist())


def random_system(rng, kind, width, count, density=None):
    """(rows, rhs) of one random local system of a given kind (KINDS).

    A deficient system has columns drawn from a space of lower rank. A
    zero_rows system is consistent but for added all-zero rows with r = 1.
    """
    density = density if density is not None else float(rng.choice([0.05, 0.15, 0.5]))
    extra = 0
    if kind == "inconsistent":
        extra = 1
    elif kind == "zero_rows":
        extra = min(count, int(rng.integers(1, 4)))
    count -= extra
    if kind == "deficient":
        span = int(rng.integers(1, max(2, width // 2)))
        basis = [random_mask(rng, width, 0.5) for _ in range(span)]
        rows = []
        for _ in range(count):
            row = 0
            for vector in basis:
                if rng.random() < density + 0.2:
                    row ^= vector
            rows.append(row)
    else:
        rows = [random_mask(rng, width, density) for _ in range(count)]
    solution = random_mask(rng, width, 0.5)
    rhs = [bin(row & solution).count("1") % 2 for row in rows]
    if kind == "inconsistent":
        # The sum of some rows with its right-hand side inverted
        chosen = rng.choice(count, size=min(count, int(rng.integers(1, 4))), replace=False) if count else []
        row = bit = 0
        for index in list(chosen):
            row ^= rows[index]
            bit ^= rhs[index]
        position = int(rng.integers(0, count + 1))
        rows.insert(position, row)
        rhs.insert(position, bit ^ 1)
    elif kind == "zero_rows":
        for _ in range(extra):
            position = int(rng.integers(0, len(rows) + 1))
            rows.insert(position, 0)
            rhs.insert(position, 1)
    return rows, rhs


# ============================================================================
# Vector files
# ============================================================================


def vector_line(rows, rhs, width, prior, flipped, cs_order):
    """One record of the vector file (see write_vectors)."""
    is_consistent = consistent(rows, rhs, width)
    pivots = echelon_pivots(rows, width)
    pivot_mask = sum(1 << j for j in pivots)
    osd0 = chosen_mask = chosen = dw = 0
    if is_consistent:
        candidates, metrics, chosen = choose(rows, rhs, width, prior, flipped, cs_order, pivots)
        osd0, chosen_mask, dw = candidates[0], candidates[chosen], metrics[chosen]
    priors = sum((int(prior[j]) & 0xFF) << (8 * j) for j in range(width))
    flip_mask = sum(int(flipped[j]) << j for j in range(width))
    fields = ["%02x" % width, "%03x" % len(rows), "%02x" % cs_order, "%x" % int(is_consistent),
              "%016x" % pivot_mask, "%016x" % osd0, "%02x" % chosen, "%016x" % chosen_mask, "%04x" % (dw & 0xFFFF),
              "%0128x" % priors, "%016x" % flip_mask]
    fields += ["%017x" % (bit << 64 | row) for row, bit in zip(rows, rhs)]
    return " ".join(fields)


def parse_line(line):
    """Fields of one vector record as integers, rows as (mask, rhs) pairs."""
    tokens = line.split()
    width, count, cs_order, is_consistent = (int(token, 16) for token in tokens[:4])
    dw = int(tokens[8], 16)
    priors = int(tokens[9], 16)
    rows = [int(token, 16) for token in tokens[11:]]
    if len(rows) != count:
        raise ValueError("record holds %d rows, its count is %d" % (len(rows), count))
    return {
        "width": width, "cs_order": cs_order, "consistent": bool(is_consistent),
        "pivots": int(tokens[4], 16), "osd0": int(tokens[5], 16), "chosen": int(tokens[6], 16),
        "chosen_mask": int(tokens[7], 16), "dw": dw - 0x10000 if dw & 0x8000 else dw,
        "prior": [((priors >> (8 * j)) & 0xFF) - (0x100 if (priors >> (8 * j)) & 0x80 else 0) for j in range(width)],
        "flipped": [(int(tokens[10], 16) >> j) & 1 for j in range(width)],
        "rows": [row & ((1 << 64) - 1) for row in rows], "rhs": [row >> 64 for row in rows],
    }


def random_record(rng, kind=None, width=None, count=None, cs_order=None):
    kind = kind or str(rng.choice(KINDS))
    width = width if width is not None else int(rng.choice([COLUMNS, COLUMNS, int(rng.integers(1, COLUMNS))]))
    count = count if count is not None else int(rng.choice([1, int(rng.integers(2, 100)), 768]))
    cs_order = cs_order if cs_order is not None else int(rng.choice([0, 1, 16, int(rng.integers(0, 17))]))
    rows, rhs = random_system(rng, kind, width, count)

    # Small priors give many equal metrics
    spread = int(rng.choice([2, 127]))
    prior = [int(value) for value in rng.integers(-spread, spread + 1, size=width)]
    flipped = [int(value) for value in rng.integers(0, 2, size=width)]
    return rows, rhs, width, prior, flipped, cs_order


def write_vectors(path, count, seed_name):
    """Write count random local systems to path, one record per line, fields in hexadecimal.

    Fields, separated by one space:

    1. n, the number of columns (2 digits)
    2. the number of local rows (3 digits)
    3. OSD_CS_ORDER, 0 to 16 (2 digits)
    4. 1 when the system is consistent, else 0 (1 digit)
    5. pivot columns, bit j for column j (16 digits)
    6. OSD-0 solution d, bit j for column j, 0 when inconsistent (16 digits)
    7. index of the chosen candidate, 0 for OSD-0 and i for the order-1
       candidate of the i-th free column, 0 when inconsistent (2 digits)
    8. chosen solution d* (16 digits)
    9. dw of d*, 16-bit two's complement (4 digits)
    10. lambda of every column, bits 8j+7:8j for column j, two's complement (128 digits)
    11. e of every column, bit j for column j (16 digits)
    12. then one field a local row, in arrival order: bit 64 is r and bits 63:0 the
        row, bit j for column j (17 digits)

    Columns at or above n are zero in every field.
    """
    rng = codes.rng_for(seed_name)
    with open(path, "w") as handle:
        for _ in range(count):
            handle.write(vector_line(*random_record(rng)) + "\n")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Random local systems with their GF(2) reference results")
    parser.add_argument("out", help="vector file to write")
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--seed", default="osd_vectors")
    args = parser.parse_args(argv)
    write_vectors(args.out, args.count, args.seed)
    print("%d local systems written to %s" % (args.count, args.out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
