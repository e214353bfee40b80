import itertools
from dataclasses import dataclass, field

import galois
import numpy as np

GF2 = galois.GF(2)

BUILDS = {
    "large": dict(n_max=4096, m_max=2048, e_max=16384, weight_max=16, c_max=128, r_max=256, lambda_max=16),
    "small": dict(n_max=1024, m_max=512, e_max=4096, weight_max=16, c_max=64, r_max=128, lambda_max=16),
}

SUCCESS = 0
UNCOVERED = 1
UNSOLVABLE = 2
INTERNAL = 3
ABORTED = 4
REJECTED = 5

NO_ERROR = 0
SETTINGS_ERROR = 1


class Table:
    """H by columns: the check list of every variable, in the order the host packs it."""

    def __init__(self, num_vars, num_checks, columns):
        if len(columns) != num_vars:
            raise ValueError(f"{len(columns)} columns for N = {num_vars}")
        for v, checks in enumerate(columns):
            if len(set(checks)) != len(checks) or any(not 0 <= c < num_checks for c in checks):
                raise ValueError(f"column {v} repeats a check or leaves 0..M-1")
        self.num_vars = num_vars
        self.num_checks = num_checks
        self.columns = [list(int(c) for c in checks) for checks in columns]
        self.edges = sum(len(checks) for checks in self.columns)

    @classmethod
    def from_matrix(cls, h):
        h = np.asarray(h, dtype=np.uint8)
        return cls(h.shape[1], h.shape[0], [np.flatnonzero(h[:, v]).tolist() for v in range(h.shape[1])])

    @classmethod
    def from_pointers(cls, num_vars, num_checks, pointers, checks):
        if len(pointers) != num_vars + 1 or pointers[0] != 0 or pointers[-1] != len(checks):
            raise ValueError("pointer list does not match N and E")
        return cls(num_vars, num_checks, [checks[pointers[v]:pointers[v + 1]] for v in range(num_vars)])

    def pointers(self):
        return np.concatenate([[0], np.cumsum([len(checks) for checks in self.columns])]).astype(int).tolist()

    def check_list(self):
        return [c for checks in self.columns for c in checks]

    def matrix(self):
        h = np.zeros((self.num_checks, self.num_vars), dtype=np.uint8)
        for v, checks in enumerate(self.columns):
            h[checks, v] = 1
        return h

    def fits(self, build):
        limits = BUILDS[build]
        return (1 <= self.num_vars <= limits["n_max"] and 1 <= self.num_checks <= limits["m_max"]
                and self.edges <= limits["e_max"]
                and all(len(checks) <= limits["weight_max"] for checks in self.columns))


@dataclass
class Settings:
    threshold: int
    column_limit: int
    order: int


@dataclass
class Result:
    status: int
    error: int = NO_ERROR
    columns_used: int = 0
    rows_used: int = 0
    rank: int = 0
    candidate: int = 0
    cost: int = 0
    correction: np.ndarray = None
    selection: list = field(default_factory=list)
    pivots: list = field(default_factory=list)
    nonpivots: list = field(default_factory=list)
    flips: list = field(default_factory=list)


# soft values

def hard_decisions(soft, num_vars):
    soft = np.asarray(soft, dtype=np.int64)[:num_vars]
    return (soft < 0).astype(np.uint8)


def reliabilities(soft, num_vars):
    soft = np.asarray(soft, dtype=np.int64)[:num_vars]
    return np.minimum(np.abs(soft), 127)


# residual

def residual(table, syndrome, hard):
    r = np.asarray(syndrome, dtype=np.uint8)[:table.num_checks].copy()
    for v in np.flatnonzero(hard):
        r[table.columns[v]] ^= 1
    return r


# selection

def select(reliability, threshold, column_limit):
    """Variables of magnitude at most the threshold, least reliable first, ties to the lower index."""
    candidates = [v for v in range(len(reliability)) if reliability[v] <= threshold]
    candidates.sort(key=lambda v: (int(reliability[v]), v))
    return candidates[:column_limit]


# build

def build(table, selection, r, r_max):
    """Longest prefix of the list whose checks fit r_max rows, with the dense array augmented by r."""
    row_of_check = {}
    row_checks = []
    used = 0
    for v in selection:
        new_checks = [c for c in table.columns[v] if c not in row_of_check]
        if len(row_checks) + len(new_checks) > r_max:
            break
        for c in new_checks:
            row_of_check[c] = len(row_checks)
            row_checks.append(c)
        used += 1

    array = np.zeros((len(row_checks), used + 1), dtype=np.uint8)
    for k, v in enumerate(selection[:used]):
        for c in table.columns[v]:
            array[row_of_check[c], k] = 1
    array[:, used] = r[row_checks]
    return used, row_checks, array


def uncovered_checks(r, row_checks):
    covered = np.zeros(r.size, dtype=bool)
    covered[row_checks] = True
    return np.flatnonzero((r == 1) & ~covered).tolist()


# elimination

def eliminate(array):
    """Gauss-Jordan over GF(2), columns left to right, pivot on the lowest-numbered free row.

    Returns the reduced array and the pivot row of every column (None for a non-pivot column).
    """
    reduced = array.copy()
    rows, width = reduced.shape
    has_pivot = np.zeros(rows, dtype=bool)
    pivot_row = []
    for k in range(width - 1):
        free = np.flatnonzero(~has_pivot & (reduced[:, k] == 1))
        if free.size == 0:
            pivot_row.append(None)
            continue
        p = int(free[0])
        has_pivot[p] = True
        pivot_row.append(p)
        others = np.flatnonzero(reduced[:, k] == 1)
        others = others[others != p]
        reduced[others] ^= reduced[p]
    return reduced, pivot_row


def consistent(reduced, pivot_row):
    pivoted = {p for p in pivot_row if p is not None}
    return all(reduced[row, -1] == 0 for row in range(reduced.shape[0]) if row not in pivoted)


def galois_cross_check(array, reduced, pivot_row):
    """Compare rank, pivot columns and reduced rows with galois row_reduce of the same augmented array."""
    if array.shape[0] == 0:
        return
    columns = array.shape[1] - 1
    rref = np.asarray(GF2(array).row_reduce(), dtype=np.uint8)
    leading = [int(np.flatnonzero(row)[0]) for row in rref if row.any()]
    pivot_columns = [k for k, p in enumerate(pivot_row) if p is not None]
    coefficient_rank = int(np.linalg.matrix_rank(GF2(array[:, :columns]))) if columns else 0
    if coefficient_rank != len(pivot_columns):
        raise AssertionError(f"rank {len(pivot_columns)}, galois {coefficient_rank}")
    if [k for k in leading if k < columns] != pivot_columns:
        raise AssertionError("pivot columns differ from galois")
    if (columns in leading) == consistent(reduced, pivot_row):
        raise AssertionError("consistency differs from galois")
    if columns not in leading:
        for order, k in enumerate(pivot_columns):
            if not np.array_equal(reduced[pivot_row[k]], rref[order]):
                raise AssertionError(f"reduced row of column {k} differs from galois")


# candidates

def candidate_flips(order, nonpivots):
    """Non-pivot list positions flipped by each candidate: OSD-0, singles, then pairs."""
    first = nonpivots[:order]
    flips = [()]
    flips += [(a,) for a in first]
    flips += list(itertools.combinations(first, 2))
    return flips


def solve_candidate(reduced, pivot_row, flipped):
    columns = reduced.shape[1] - 1
    x = np.zeros(columns, dtype=np.uint8)
    for k in flipped:
        x[k] = 1
    for k, p in enumerate(pivot_row):
        if p is not None:
            x[k] = (int(reduced[p, -1]) + sum(int(reduced[p, j]) for j in flipped)) % 2
    return x


def cost(x, list_reliability):
    return int(np.dot(x.astype(np.int64), np.asarray(list_reliability, dtype=np.int64)))


def best_candidate(reduced, pivot_row, order, list_reliability):
    nonpivots = [k for k, p in enumerate(pivot_row) if p is None]
    flips = candidate_flips(order, nonpivots)
    best = None
    for index, flipped in enumerate(flips):
        x = solve_candidate(reduced, pivot_row, flipped)
        total = cost(x, list_reliability)
        if best is None or total < best[1]:
            best = (index, total, x)
    return best, nonpivots, flips


# job

def settings_valid(settings, limits):
    return (1 <= settings.column_limit <= limits["c_max"] and 0 <= settings.order <= limits["lambda_max"]
            and 0 <= settings.threshold <= 127)


def run_job(table, syndrome, soft, settings, build_name="large", cross_check=True, limits=None):
    limits = limits or BUILDS[build_name]
    n = table.num_vars
    if not settings_valid(settings, limits):
        return Result(status=REJECTED, error=SETTINGS_ERROR)

    hard = hard_decisions(soft, n)
    reliability = reliabilities(soft, n)
    r = residual(table, syndrome, hard)
    selection = select(reliability, settings.threshold, settings.column_limit)
    used, row_checks, array = build(table, selection, r, limits["r_max"])
    listed = selection[:used]
    result = Result(status=SUCCESS, columns_used=used, rows_used=len(row_checks),
                    correction=hard.copy(), selection=listed)

    if uncovered_checks(r, row_checks):
        result.status = UNCOVERED
        return result

    reduced, pivot_row = eliminate(array)
    if cross_check:
        galois_cross_check(array, reduced, pivot_row)
    result.rank = sum(p is not None for p in pivot_row)
    result.pivots = [k for k, p in enumerate(pivot_row) if p is not None]
    if not consistent(reduced, pivot_row):
        result.status = UNSOLVABLE
        return result

    list_reliability = reliability[listed]
    (index, total, x), nonpivots, flips = best_candidate(reduced, pivot_row, settings.order, list_reliability)
    result.nonpivots = nonpivots
    result.flips = list(flips[index])
    result.candidate = index
    result.cost = total
    correction = hard.copy()
    for k in np.flatnonzero(x):
        correction[listed[k]] ^= 1
    result.correction = correction
    return result


def syndrome_of(table, correction):
    return (table.matrix().astype(np.int64) @ np.asarray(correction, dtype=np.int64)) % 2
