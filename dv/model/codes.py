# ============================================================================
# codes.py : CSS and classical code generators
# ============================================================================

import hashlib
from dataclasses import dataclass

import galois
import numpy as np

GF2 = galois.GF(2)
MAX_OBSERVABLES = 64


def seed_value(name):
    """Integer seed from a readable seed name."""
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


def rng_for(name):
    return np.random.default_rng(seed_value(name))


@dataclass
class Code:
    """A code decoded against X errors: checks hz, observables lz."""
    name: str
    hx: np.ndarray
    hz: np.ndarray
    lz: np.ndarray
    plane_hint: object = None
    layout: object = None

    @property
    def n(self):
        return self.hz.shape[1]

    @property
    def checks(self):
        return self.hz.shape[0]


# ============================================================================
# GF(2) helpers
# ============================================================================


def rank(matrix):
    if matrix.size == 0:
        return 0
    return int(np.linalg.matrix_rank(GF2(np.asarray(matrix, dtype=np.uint8) & 1)))


def css_logicals(hx, hz):
    """Basis of ker(hx) modulo the row space of hz (Z logicals)."""
    n = hz.shape[1]
    if hx.shape[0]:
        kernel = np.asarray(GF2(hx.astype(np.uint8)).null_space(), dtype=np.uint8)
    else:
        kernel = np.eye(n, dtype=np.uint8)
    basis = np.asarray(GF2(hz.astype(np.uint8)).row_space(), dtype=np.uint8)
    current = basis
    level = rank(current)
    logicals = []
    for vector in kernel:
        trial = np.vstack([current, vector[None, :]])
        trial_rank = rank(trial)
        if trial_rank > level:
            current, level = trial, trial_rank
            logicals.append(vector)
    return np.array(logicals, dtype=np.uint8).reshape(-1, n)


def classical_observables(h, count=MAX_OBSERVABLES):
    """Unit vectors on non-pivot columns complete the row space of h."""
    reduced = np.asarray(GF2(h.astype(np.uint8)).row_reduce(), dtype=np.uint8)
    pivots = set()
    for row in reduced:
        nonzero = np.nonzero(row)[0]
        if nonzero.size:
            pivots.add(int(nonzero[0]))
    free = [column for column in range(h.shape[1]) if column not in pivots][:count]
    observables = np.zeros((len(free), h.shape[1]), dtype=np.uint8)
    observables[np.arange(len(free)), free] = 1
    return observables


# ============================================================================
# Classical building blocks
# ============================================================================


def random_regular(rows, columns, column_weight, rng, row_weight=None, tries=200):
    """Random matrix with fixed column weight and rows as even as possible, no repeated edge."""
    for _ in range(tries):
        h = np.zeros((rows, columns), dtype=np.uint8)
        limit = row_weight if row_weight is not None else -(-columns * column_weight // rows)
        fill = np.zeros(rows, dtype=np.int64)
        ok = True
        for column in rng.permutation(columns):
            room = np.nonzero(fill < limit)[0]
            if room.size < column_weight:
                ok = False
                break
            order = room[np.lexsort((rng.random(room.size), fill[room]))]
            chosen = order[:column_weight]
            h[chosen, column] = 1
            fill[chosen] += 1
        if ok and not np.any(h.sum(axis=1) == 0):
            return h
    raise RuntimeError("no random regular matrix found")


def cyclic_shift(size, power):
    return np.roll(np.eye(size, dtype=np.uint8), power % size, axis=1)


# ============================================================================
# Code families
# ============================================================================


def hypergraph_product(h1, h2, name="hgp"):
    m1, n1 = h1.shape
    m2, n2 = h2.shape
    hx = np.hstack([np.kron(h1, np.eye(n2, dtype=np.uint8)), np.kron(np.eye(m1, dtype=np.uint8), h2.T)]) & 1
    hz = np.hstack([np.kron(np.eye(n1, dtype=np.uint8), h2), np.kron(h1.T, np.eye(m2, dtype=np.uint8))]) & 1
    return Code(name, hx, hz, css_logicals(hx, hz)[:MAX_OBSERVABLES])


def random_hypergraph_product(rows, columns, column_weight, seed_name):
    rng = rng_for(seed_name)
    h1 = random_regular(rows, columns, column_weight, rng)
    h2 = random_regular(rows, columns, column_weight, rng)
    return hypergraph_product(h1, h2, "hgp_%dx%d_%s" % (rows, columns, seed_name))


def bivariate_bicycle(l, m, a_terms, b_terms, name="bb"):
    """Two-block quasi-cyclic code, terms given as ('x', power) or ('y', power)."""
    x = np.kron(cyclic_shift(l, 1), np.eye(m, dtype=np.uint8))
    y = np.kron(np.eye(l, dtype=np.uint8), cyclic_shift(m, 1))

    def poly(terms):
        total = np.zeros((l * m, l * m), dtype=np.int64)
        for variable, power in terms:
            base = x if variable == "x" else y
            total += np.linalg.matrix_power(base.astype(np.int64), power)
        return (total & 1).astype(np.uint8)

    a = poly(a_terms)
    b = poly(b_terms)
    hx = np.hstack([a, b])
    hz = np.hstack([b.T, a.T])
    return Code(name, hx, hz, css_logicals(hx, hz)[:MAX_OBSERVABLES])


def random_sparse(rows, columns, column_weight, seed_name, row_weight=None):
    """Classical parity checks decoded alone, observables on free columns."""
    rng = rng_for(seed_name)
    h = random_regular(rows, columns, column_weight, rng, row_weight)
    return Code("sparse_%dx%d_%s" % (rows, columns, seed_name), np.zeros((0, columns), dtype=np.uint8), h,
                classical_observables(h))


def planar_sparse(rows, columns, column_weight, seed_name, planes=8):
    """Random sparse checks built from one block per plane, each row even over the blocks."""
    rng = rng_for(seed_name)
    block = columns // planes
    row_weight = column_weight * block // rows
    h = np.hstack([random_regular(rows, block, column_weight, rng, row_weight) for _ in range(planes)])
    code = Code("planar_%dx%d_%s" % (rows, columns, seed_name), np.zeros((0, columns), dtype=np.uint8), h,
                classical_observables(h))
    code.plane_hint = np.arange(columns) // block
    return code


def spread_weights(count, total, low, high, rng, peaks=0):
    """Integer weights in [low, high] summing to total, with peaks entries at high."""
    weights = rng.integers(low, high + 1, size=count)
    weights[rng.permutation(count)[:peaks]] = high
    fixed = np.zeros(count, dtype=bool)
    fixed[np.flatnonzero(weights == high)[:peaks]] = True
    while weights.sum() != total:
        step = 1 if weights.sum() < total else -1
        index = int(rng.integers(count))
        if not fixed[index] and low <= weights[index] + step <= high:
            weights[index] += step
    return weights


def random_degrees(row_weights, column_weights, rng, tries=50):
    """Random matrix with the given row and column weights and no repeated edge."""
    rows, columns = len(row_weights), len(column_weights)
    for _ in range(tries):
        h = np.zeros((rows, columns), dtype=np.uint8)
        room = np.array(row_weights, dtype=np.int64)
        ok = True
        for column in sorted(range(columns), key=lambda c: (-column_weights[c], rng.random())):
            weight = int(column_weights[column])
            candidates = np.flatnonzero(room > 0)
            if candidates.size < weight:
                ok = False
                break
            # Rows with the most room first, drawn with a random spread
            key = room[candidates] * rng.uniform(0.6, 1.0, size=candidates.size)
            chosen = candidates[np.argsort(-key, kind="stable")[:weight]]
            h[chosen, column] = 1
            room[chosen] -= 1
        if ok and not room.any():
            return h
    raise RuntimeError("no random matrix with these weights found")


def random_limits(rows, columns, edges, row_range, column_range, seed_name):
    """Random checks with spread row and column weights, some at each upper limit."""
    rng = rng_for(seed_name)
    row_weights = spread_weights(rows, edges, row_range[0], row_range[1], rng, peaks=max(1, rows // 32))
    column_weights = spread_weights(columns, edges, column_range[0], column_range[1], rng,
                                    peaks=max(1, columns // 64))
    h = random_degrees(row_weights, column_weights, rng)
    return Code("limits_%dx%d_%s" % (rows, columns, seed_name), np.zeros((0, columns), dtype=np.uint8), h,
                classical_observables(h))


def two_block_qc(size, a_count, b_count, seed_name):
    """Two-block quasi-cyclic code from random circulant terms.

    Even term counts make both polynomials divisible by 1 + x, so the code
    keeps at least two logical qubits.
    """
    rng = rng_for(seed_name)
    powers = rng.permutation(size)
    a_terms = [("x", int(power)) for power in sorted(powers[:a_count])]
    b_terms = [("x", int(power)) for power in sorted(powers[a_count:a_count + b_count])]
    return bivariate_bicycle(size, 1, a_terms, b_terms, "qc%d_%s" % (size, seed_name))


def two_block_balanced(size, a_count, b_count, seed_name, planes=8):
    """Two-block quasi-cyclic code whose circulants spread evenly over the planes.

    Column j of either block sits in plane j mod 8, so row i meets the
    column of term t in plane (i - t) mod 8. The residues -t mod 8 of the
    terms fill every plane three times a row, and the two planes that get
    only two data terms are left to the measurement columns.
    """
    rng = rng_for(seed_name)
    terms = a_count + b_count
    per_plane = -(-(terms + 2) // planes)
    if planes * per_plane != terms + 2 or size % planes:
        raise ValueError("the term counts do not fill the planes evenly")
    spare = [int(p) for p in rng.permutation(planes)[:2]]
    residues = []
    for p in range(planes):
        residues += [p] * (per_plane - (1 if p in spare else 0))
    quotients = rng.permutation(size // planes)
    powers = [int(quotient) * planes + (-residue) % planes
              for residue, quotient in zip(rng.permutation(residues), quotients)]
    order = rng.permutation(terms)
    a_terms = [("x", powers[index]) for index in sorted(order[:a_count])]
    b_terms = [("x", powers[index]) for index in sorted(order[a_count:])]
    code = bivariate_bicycle(size, 1, a_terms, b_terms, "qcb%d_%s" % (size, seed_name))
    code.layout = {"size": size, "spare": spare, "planes": planes}
    return code


def two_block_window_layout(code, window, lanes):
    """Plane and bank of every window column, and row groups, of a balanced two-block window.

    A group holds the rows of one round with one residue i mod 8. Each term
    then puts all of the group's edges in one plane, one in every bank, so
    every (plane, bank) cell carries three edges.
    """
    layout = code.layout
    size, planes = layout["size"], layout["planes"]
    if window.r_d != size or size != lanes * planes:
        raise ValueError("the window does not match the layout")
    plane = np.zeros(window.columns, dtype=np.int64)
    bank = np.zeros(window.columns, dtype=np.int64)
    for column in range(window.columns):
        r, offset = divmod(column, window.per_round)
        j = offset % size
        plane[column] = j % planes
        if offset >= 2 * size:
            plane[column] = (j + layout["spare"][r % 2]) % planes
        bank[column] = (j // planes) % lanes
    groups = [[r * window.r_d + residue + planes * k for k in range(lanes)]
              for r in range(window.w) for residue in range(planes)]
    return plane, bank, groups


def hypergraph_product_balanced(seed_name, planes=8):
    """Hypergraph product whose rows spread evenly over the planes, 768 columns and 256 checks a round.

    h1 (16 x 16) holds two 8 x 8 blocks of column and row weight 6, one on
    the even rows and columns and one on the odd, so row d of h1 stands for
    plane d // 2 and every column of h1 leaves two planes spare. h2 (16 x 32)
    has two columns of each block of 4 in every row, and rows 2i and 2i + 1
    split each block between them. A check then meets 2 first-block columns
    and 1 second-block or measurement column in every plane.
    """
    rng = rng_for(seed_name)
    half = planes
    h1 = np.zeros((2 * half, 2 * half), dtype=np.uint8)
    spare = np.zeros((2 * half, 2), dtype=np.int64)
    for parity in range(2):
        first = rng.permutation(half)
        second = first[(np.arange(half) + 1 + rng.integers(half - 1)) % half]
        block = np.ones((half, half), dtype=np.uint8)
        block[first, np.arange(half)] = 0
        block[second, np.arange(half)] = 0
        h1[parity::2, parity::2] = block
        spare[parity::2, 0] = first
        spare[parity::2, 1] = second
    width = 4
    h2 = np.zeros((2 * half, planes * width), dtype=np.uint8)
    for pair in range(half):
        for p in range(planes):
            chosen = rng.permutation(width)[:width // 2]
            for position in range(width):
                h2[2 * pair + int(position not in chosen), p * width + position] = 1
    code = hypergraph_product(h1, h2, "hgpb_%s" % seed_name)
    code.layout = {"kind": "hgp", "h1": h1, "h2": h2, "spare": spare, "planes": planes}
    return code


def hypergraph_window_layout(code, window, lanes):
    """Plane and bank of every window column, and row groups, of a balanced hypergraph-product window.

    A group holds, in one round, the checks (a, b) with a in {2j, 2j + 1}
    and b in {2i, 2i + 1}, i = (j + shift) mod 8. It then holds every
    first-block column once, two of them in each bank of a plane, and the
    other edge of each check a plane in its own bank, so every (plane, bank)
    cell carries three edges and no column is shared inside a group.
    """
    layout = code.layout
    h1, h2, spare, planes = layout["h1"], layout["h2"], layout["spare"], layout["planes"]
    m1, n1 = h1.shape
    m2, n2 = h2.shape
    width = n2 // planes
    if window.r_d != n1 * m2 or window.n != n1 * n2 + m1 * m2 or n1 * m2 != lanes * planes or lanes != 2 * n1:
        raise ValueError("the window does not match the layout")
    plane = np.zeros(window.columns, dtype=np.int64)
    bank = np.zeros(window.columns, dtype=np.int64)
    for column in range(window.columns):
        r, offset = divmod(column, window.per_round)
        if offset < n1 * n2:
            a, c = divmod(offset, n2)
            plane[column] = c // width
            bank[column] = 2 * a + (c % width) // 2
        elif offset < window.n:
            d, b = divmod(offset - n1 * n2, m2)
            plane[column] = d // 2
            bank[column] = 4 * (b // 2) + 2 * (d % 2) + b % 2
        else:
            a, b = divmod(offset - window.n, m2)
            plane[column] = spare[a, r % 2]
            bank[column] = 4 * (b // 2) + 2 * (a % 2) + b % 2
    groups = []
    for r in range(window.w):
        for shift in range(planes):
            groups.append([r * window.r_d + (2 * j + e) * m2 + 2 * ((j + shift) % planes) + f
                           for j in range(n1 // 2) for e in range(2) for f in range(2)])
    return plane, bank, groups


def explicit_code(h, name, observables=None):
    h = np.asarray(h, dtype=np.uint8)
    lz = classical_observables(h) if observables is None else np.asarray(observables, dtype=np.uint8)
    return Code(name, np.zeros((0, h.shape[1]), dtype=np.uint8), h, lz)


# ============================================================================
# Named codes
# ============================================================================

BB72_A = [("x", 3), ("y", 1), ("y", 2)]
BB72_B = [("y", 3), ("x", 1), ("x", 2)]


def named_code(name, seed_name="code"):
    """Codes used by the cases, the accuracy run and the compile reports."""
    if name == "bb72":
        return bivariate_bicycle(6, 6, BB72_A, BB72_B, "bb72")
    if name == "bb144":
        return bivariate_bicycle(12, 6, BB72_A, BB72_B, "bb144")
    if name == "hgp52":
        return random_hypergraph_product(4, 6, 2, seed_name)
    if name == "sparse_64x128":
        return random_sparse(64, 128, 3, seed_name)
    if name == "sparse_128x256":
        return random_sparse(128, 256, 3, seed_name)
    if name == "sparse_1024x4096":
        return random_sparse(1024, 4096, 6, seed_name, row_weight=24)
    if name == "planar_1024x4096":
        return planar_sparse(1024, 4096, 6, seed_name)
    if name == "sparse_192x512_w32":
        return random_sparse(192, 512, 12, seed_name, row_weight=32)
    if name == "sparse_768x2048_w32":
        return random_sparse(768, 2048, 12, seed_name, row_weight=32)
    if name == "sparse_768x4096_w32":
        return random_sparse(768, 4096, 6, seed_name, row_weight=32)
    if name == "limits_1024x4096":
        return random_limits(1024, 4096, 24576, (16, 32), (3, 12), seed_name)
    if name == "limits_256x768":
        return random_limits(256, 768, 5696, (14, 30), (3, 12), seed_name)
    if name == "qc_256_w22":
        return two_block_qc(256, 12, 10, seed_name)
    if name == "qcb_256_w22":
        return two_block_balanced(256, 12, 10, seed_name)
    if name == "hgpb_768":
        return hypergraph_product_balanced(seed_name)
    raise ValueError("unknown code %s" % name)


def check_css(code):
    """Commutation and logical count of a code."""
    if code.hx.shape[0]:
        assert not np.any((code.hx.astype(np.int64) @ code.hz.T.astype(np.int64)) & 1)
        assert not np.any((code.hx.astype(np.int64) @ code.lz.T.astype(np.int64)) & 1)
    return code.n - rank(code.hx) - rank(code.hz)
