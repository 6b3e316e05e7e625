# ============================================================================
# directed.py : directed local systems for the OSD core testbench
# ============================================================================

import argparse
import sys

from dv.model import osd_vectors


def system(rows, width, cs_order, prior, flipped=None):
    """One record. rows are (mask, r) pairs, prior and flipped are per column."""
    flipped = flipped if flipped is not None else [0] * width
    masks = [mask for mask, _ in rows]
    rhs = [bit for _, bit in rows]
    return osd_vectors.vector_line(masks, rhs, width, prior, flipped, cs_order)


def cases():
    full = (1 << 64) - 1
    identity = [(1 << j, 1) for j in range(64)]
    records = [
        # OSD-0 and the order-1 candidate of column 1 have equal dw
        system([(0b11, 1)], 2, 1, [5, 5]),
        # Two order-1 candidates tie below OSD-0, the lower free column wins
        system([(0b111, 1)], 3, 16, [10, -3, -3]),
        # A later order-1 candidate is strictly lower
        system([(0b111, 1)], 3, 16, [10, -3, -4]),
        # A set bit of e negates the prior
        system([(0b111, 1)], 3, 2, [10, 5, 4], [0, 1, 0]),
        # Every prior 0, so every candidate ties with OSD-0
        system([(0b1011, 0), (0b0110, 1)], 4, 16, [0] * 4),
        # Largest and smallest sums
        system(identity, 64, 16, [127] * 64),
        system(identity, 64, 16, [-127] * 64),
        system(identity, 64, 16, [127] * 64, [1] * 64),
        # One row of weight 64 with r = 0 leaves 63 free columns, of which 16 are candidates
        system([(full, 0)], 64, 16, [(j % 7) - 3 for j in range(64)]),
        # Fewer free columns than the order
        system([(0b0011, 1), (0b0110, 0), (0b1000, 1)], 5, 16, [1, 2, 3, 4, -5]),
        # One column, one row
        system([(1, 1)], 1, 16, [-7]),
        # Order 0, OSD-0 only
        system([(0b101, 1), (0b010, 1)], 3, 0, [1, -1, 1]),
        # An all-zero row with r = 1 among consistent rows
        system([(0b01, 1), (0, 1), (0b10, 0)], 2, 1, [1, 1]),
        # An all-zero row with r = 1 as the only row
        system([(0, 1)], 8, 4, [1] * 8),
        # Equal rows with opposite r
        system([(0b110, 1), (0b110, 0)], 3, 1, [1, 1, 1]),
        # Column 63 alone is the last pivot
        system([(1 << 63, 1)], 64, 16, [1] * 64),
    ]
    return records


def main(argv=None):
    parser = argparse.ArgumentParser(description="Directed local systems with their GF(2) reference results")
    parser.add_argument("out", help="vector file to write")
    args = parser.parse_args(argv)
    records = cases()
    with open(args.out, "w") as handle:
        for record in records:
            handle.write(record + "\n")
    print("%d directed systems written to %s" % (len(records), args.out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
