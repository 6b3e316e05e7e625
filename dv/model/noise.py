# ============================================================================
# noise.py : phenomenological noise and sliding windows
# ============================================================================

import math
from dataclasses import dataclass

import numpy as np
import scipy.sparse as sparse

PRIOR_MAX = 127


def quantize_llr(llr):
    """LLR to an 8-bit prior with an LSB of 0.25, half away from zero."""
    scaled = 4.0 * float(llr)
    value = math.floor(abs(scaled) + 0.5)
    return int(max(-PRIOR_MAX, min(PRIOR_MAX, value if scaled >= 0 else -value)))


def llr_of(probability):
    if probability <= 0:
        return 4.0 * PRIOR_MAX
    if probability >= 1:
        return -4.0 * PRIOR_MAX
    return math.log((1 - probability) / probability)


@dataclass
class Window:
    """Parity-check matrix of one window and what the table carries per column."""
    h: sparse.csr_matrix
    r_d: int
    w: int
    c: int
    n: int
    measurement: bool
    prior: np.ndarray
    llr: np.ndarray
    observables: np.ndarray
    commit: np.ndarray
    fold_rows: list

    @property
    def rows(self):
        return self.h.shape[0]

    @property
    def columns(self):
        return self.h.shape[1]

    @property
    def per_round(self):
        return self.n + (self.r_d if self.measurement else 0)

    def obs_masks(self):
        weights = (np.uint64(1) << np.arange(self.observables.shape[0], dtype=np.uint64))
        return (self.observables.astype(np.uint64) * weights[:, None]).sum(axis=0).astype(np.uint64)

    def set_priors(self, priors, llr=None):
        self.prior = np.asarray(priors, dtype=np.int64)
        self.llr = self.prior * 0.25 if llr is None else np.asarray(llr, dtype=float)


def fold_rows_of(h, commit, c, r_d):
    """Every buffer check touched by commit columns, with its target in the next window."""
    csr = sparse.csr_matrix(h)
    rows = []
    for row in range(c * r_d, csr.shape[0]):
        columns = csr.indices[csr.indptr[row]:csr.indptr[row + 1]]
        touched = [int(column) for column in columns if commit[column]]
        if touched:
            rows.append((sorted(touched), row - c * r_d))
    return rows


def build_window(h, observables, w, c, p, q, measurement=True):
    """Window of w rounds: per round n data columns, then r_d measurement columns."""
    h = np.asarray(h, dtype=np.uint8)
    r_d, n = h.shape
    if measurement and w <= c:
        raise ValueError("a window with measurement errors needs a buffer region (W > C)")
    per_round = n + (r_d if measurement else 0)
    rows, columns = [], []
    base_rows, base_columns = np.nonzero(h)
    for r in range(w):
        rows += list(r * r_d + base_rows)
        columns += list(r * per_round + base_columns)
        if measurement:
            for j in range(r_d):
                column = r * per_round + n + j
                rows.append(r * r_d + j)
                columns.append(column)
                if r + 1 < w:
                    rows.append((r + 1) * r_d + j)
                    columns.append(column)
    total = w * per_round
    matrix = sparse.csr_matrix((np.ones(len(rows), dtype=np.uint8), (rows, columns)), shape=(w * r_d, total))

    llr = np.zeros(total)
    obs = np.zeros((observables.shape[0], total), dtype=np.uint8)
    commit = np.zeros(total, dtype=bool)
    for r in range(w):
        start = r * per_round
        llr[start:start + n] = llr_of(p)
        obs[:, start:start + n] = observables
        if measurement:
            llr[start + n:start + per_round] = llr_of(q)
        commit[start:start + per_round] = r < c
    prior = np.array([quantize_llr(value) for value in llr], dtype=np.int64)
    return Window(matrix, r_d, w, c, n, measurement, prior, llr, obs, commit,
                  fold_rows_of(matrix, commit, c, r_d))


# ============================================================================
# Sampling
# ============================================================================


@dataclass
class JobSample:
    """Detector rounds of one job and the observables its errors flipped."""
    rounds: np.ndarray
    data_errors: np.ndarray
    measurement_errors: np.ndarray
    observable: int


def job_rounds(window, windows):
    return (windows - 1) * window.c + window.w


def sample_job(h, observables, window, windows, p, q, rng, perfect_last=True):
    total = job_rounds(window, windows)
    r_d, n = window.r_d, window.n
    data = (rng.random((total, n)) < p).astype(np.uint8)
    if window.measurement:
        meas = (rng.random((total, r_d)) < q).astype(np.uint8)
        if perfect_last:
            meas[-1] = 0
    else:
        meas = np.zeros((total, r_d), dtype=np.uint8)
    return detectors_of(h, observables, data, meas)


def detectors_of(h, observables, data, meas):
    h64 = np.asarray(h, dtype=np.int64)
    rounds = (data.astype(np.int64) @ h64.T) & 1
    rounds ^= meas
    rounds[1:] ^= meas[:-1]
    flipped = (observables.astype(np.int64) @ (data.astype(np.int64).sum(axis=0) & 1)) & 1
    observable = sum(int(bit) << index for index, bit in enumerate(flipped))
    return JobSample(rounds.astype(np.uint8), data, meas, observable)


def single_error(h, observables, window, windows, kind, job_round, index):
    """One data or measurement error at a job round."""
    total = job_rounds(window, windows)
    data = np.zeros((total, window.n), dtype=np.uint8)
    meas = np.zeros((total, window.r_d), dtype=np.uint8)
    if kind == "data":
        data[job_round, index] = 1
    else:
        meas[job_round, index] = 1
    return detectors_of(h, observables, data, meas)
