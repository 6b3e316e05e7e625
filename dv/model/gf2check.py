# ============================================================================
# gf2check.py : GF(2) checks of reported solutions and flips
# ============================================================================

from dataclasses import dataclass

import galois
import numpy as np
import scipy.sparse as sparse

from dv.model.lbp_model import OSD_NOT_BETTER, OSD_NOT_RUN, OSD_SOLVED, signed

GF2 = galois.GF(2)


@dataclass
class ParsedRecord:
    job_id: int
    window: int
    converged: bool
    failed: bool
    error: bool
    last: bool
    dump: bool
    legs: int
    iterations: int
    flips: int
    weight: int
    unsat: int
    solutions: int
    code: int
    osd: int = OSD_NOT_RUN
    solution: object = None


def parse_records(beats, variables):
    """Split record beats [(tlast, data)] into records."""
    records, current = [], []
    for tlast, data in beats:
        current.append(data)
        if tlast:
            records.append(current)
            current = []
    if current:
        raise ValueError("record without TLAST at the end")
    parsed = []
    for words in records:
        beat0, beat1, beat2 = words[:3]
        record = ParsedRecord(
            job_id=beat0 & 0xFFFF, window=(beat0 >> 16) & 0xFFFF, converged=bool(beat0 >> 32 & 1),
            failed=bool(beat0 >> 33 & 1), error=bool(beat0 >> 34 & 1), last=bool(beat0 >> 35 & 1),
            dump=bool(beat0 >> 36 & 1), legs=(beat0 >> 40) & 0x1F, iterations=(beat0 >> 48) & 0xFFF,
            flips=beat1, weight=signed(beat2 & 0xFFFFF, 20), unsat=(beat2 >> 32) & 0x7FF,
            solutions=(beat2 >> 43) & 0x1F, code=(beat2 >> 48) & 0xF, osd=(beat0 >> 37) & 0x7)
        if record.dump:
            if len(words) != 3 + variables // 64:
                raise ValueError("dump of %d beats" % (len(words) - 3))
            bits = np.zeros(variables, dtype=np.uint8)
            for index, word in enumerate(words[3:]):
                bits[index * 64:(index + 1) * 64] = [(word >> i) & 1 for i in range(64)]
            record.solution = bits
        elif len(words) != 3:
            raise ValueError("record of %d beats without DUMP" % len(words))
        parsed.append(record)
    return parsed


class WindowAlgebra:
    """The window's matrices over GF(2), kept sparse until a product is taken."""

    def __init__(self, window, column_ids):
        self.window = window
        self.h = sparse.csr_matrix(window.h, dtype=np.uint8)
        self.h_gf = GF2(self.h.toarray() & 1)
        self.l_gf = GF2(np.asarray(window.observables, dtype=np.uint8) & 1)
        self.column_ids = np.asarray(column_ids)
        self.commit = np.asarray(window.commit, dtype=bool)
        self.split = window.c * window.r_d

    def columns_of(self, physical):
        return np.asarray(physical, dtype=np.uint8)[self.column_ids]

    def fold(self, errors):
        committed = GF2(np.where(self.commit, errors, 0).astype(np.uint8))
        effect = np.asarray(self.h_gf @ committed, dtype=np.uint8)
        fold = np.zeros(self.h.shape[0], dtype=np.uint8)
        tail = effect[self.split:]
        fold[:tail.size] = tail
        return fold

    def residual(self, errors, syndrome):
        product = np.asarray(self.h_gf @ GF2(errors.astype(np.uint8)), dtype=np.uint8)
        return product ^ syndrome

    def flips(self, errors, last):
        selected = errors if last else np.where(self.commit, errors, 0)
        bits = np.asarray(self.l_gf @ GF2(selected.astype(np.uint8)), dtype=np.uint8)
        return sum(int(bit) << index for index, bit in enumerate(bits))

    def neighborhood(self, residual, radius):
        """Columns in the rows of a residual, and with radius 2 also in every row that holds one of them."""
        near = np.asarray(self.h[np.nonzero(residual)[0]].sum(axis=0)).reshape(-1) > 0
        if radius == 1:
            return near
        reached = np.asarray(self.h[:, np.nonzero(near)[0]].sum(axis=1)).reshape(-1) > 0
        return np.asarray(self.h[np.nonzero(reached)[0]].sum(axis=0)).reshape(-1) > 0


def check_job(algebra, rounds, windows, records, solutions=None, baseline=None, radius=2):
    """Check one job's records against its detector rounds; returns a list of failures.

    solutions maps a record index to the physical solution when the record has no dump.
    baseline holds the records of the same job decoded with the post-processor disabled. Up to the
    first window that the post-processor solves, the two jobs see the same syndromes, so every
    record is matched against its baseline there (section 7.4).
    """
    window = algebra.window
    failures = []
    previous = None
    raw_rounds = np.asarray(rounds, dtype=np.uint8)
    for index, record in enumerate(records):
        if record.error:
            if record.osd != OSD_NOT_RUN:
                failures.append("error record %d has OSD code %d" % (index, record.osd))
            previous = None
            continue
        physical = record.solution if record.solution is not None else (solutions or {}).get(index)
        if physical is None:
            failures.append("record %d has no solution to check" % index)
            continue
        errors = algebra.columns_of(physical)
        unused = np.ones(len(physical), dtype=bool)
        unused[algebra.column_ids] = False
        if np.any(np.asarray(physical)[unused]):
            failures.append("record %d sets a physical ID outside the window" % index)

        # Window syndrome from the detector rounds and the previous commit
        start = record.window * window.c
        syndrome = raw_rounds[start:start + window.w].reshape(-1).copy()
        if record.window > 0:
            if previous is None or previous[0] != record.window - 1:
                failures.append("record %d follows no record of window %d" % (index, record.window - 1))
                continue
            syndrome ^= algebra.fold(previous[1])

        residual = algebra.residual(errors, syndrome)
        unsatisfied = int(residual.sum())
        if record.converged and unsatisfied:
            failures.append("record %d is converged but H e + s has weight %d" % (index, unsatisfied))
        if record.unsat != unsatisfied:
            failures.append("record %d reports %d unsatisfied checks, GF(2) gives %d"
                            % (index, record.unsat, unsatisfied))
        if record.converged == record.failed:
            failures.append("record %d has CONVERGED equal to FAILED" % index)
        last = record.window == windows - 1
        flips = algebra.flips(errors, last)
        if record.flips != flips:
            failures.append("record %d flips %016x, L e gives %016x" % (index, record.flips, flips))
        weight = int(np.sum(window.prior[errors.astype(bool)]))
        if record.weight != weight:
            failures.append("record %d weight %d, priors give %d" % (index, record.weight, weight))
        failures += check_outcome(algebra, index, record, errors, residual, syndrome, baseline, radius)
        if record.osd == OSD_SOLVED:
            baseline = None
        previous = (record.window, errors)
    return failures


def check_outcome(algebra, index, record, errors, residual, syndrome, baseline, radius):
    """The OSD field of one record that is not an error record, against its baseline when one is given."""
    failures = []
    if record.osd > OSD_NOT_BETTER:
        failures.append("record %d has OSD code %d" % (index, record.osd))
    if record.osd != OSD_NOT_RUN and record.solutions:
        failures.append("record %d has OSD code %d and %d satisfying legs" % (index, record.osd, record.solutions))
    if record.osd == OSD_SOLVED and residual.any():
        failures.append("record %d is solved by the post-processor but H e' + s has weight %d"
                        % (index, int(residual.sum())))
    if baseline is None:
        return failures
    if index >= len(baseline):
        return failures + ["record %d has no baseline record" % index]
    base = baseline[index]
    fields = ("job_id", "window", "converged", "failed", "error", "last", "dump", "legs", "iterations", "flips",
              "weight", "unsat", "solutions", "code")
    if record.osd != OSD_SOLVED:
        changed = [name for name in fields if getattr(record, name) != getattr(base, name)]
        if record.solution is not None and base.solution is not None \
                and not np.array_equal(record.solution, base.solution):
            changed.append("solution")
        if changed:
            failures.append("record %d with OSD code %d differs from the baseline in %s"
                            % (index, record.osd, ", ".join(changed)))
        return failures

    # A solved window keeps the legs' counts and corrects only near the baseline's residual
    for name in ("legs", "iterations", "solutions"):
        if getattr(record, name) != getattr(base, name):
            failures.append("record %d: solved %s %d, baseline %d" % (index, name, getattr(record, name),
                                                                      getattr(base, name)))
    if base.converged or (record.unsat, record.weight) >= (base.unsat, base.weight):
        failures.append("record %d is solved, but (%d, %d) does not rank ahead of the baseline (%d, %d)"
                        % (index, record.unsat, record.weight, base.unsat, base.weight))
    if base.solution is None:
        return failures + ["record %d has no baseline solution" % index]
    before = algebra.columns_of(base.solution)
    correction = (errors ^ before).astype(bool)
    allowed = algebra.neighborhood(algebra.residual(before, syndrome), radius)
    if np.any(correction & ~allowed) or correction.sum() > 64:
        failures.append("record %d corrects %d columns, %d of them outside radius %d of the residual"
                        % (index, int(correction.sum()), int(np.sum(correction & ~allowed)), radius))
    return failures
