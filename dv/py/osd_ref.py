import itertools
import math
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

ERR_NONE = 0x00
ERR_NOT_COMMITTED = 0x01
ERR_SETTINGS = 0x02
ERR_SHORT = 0x03
ERR_LONG = 0x04
ERR_N_RANGE = 0x10
ERR_M_RANGE = 0x11
ERR_E_RANGE = 0x12
ERR_POINTER_ORDER = 0x13
ERR_POINTER_END = 0x14
ERR_WEIGHT = 0x15
ERR_CHECK_RANGE = 0x16
ERR_CHECK_REPEAT = 0x17

BOUND_REJECTED = 8


class Table:
    """A committed column table: pointers p_0 to p_N and the check index of every edge."""

    def __init__(self, num_vars, num_checks, pointers, checks):
        if len(pointers) != num_vars + 1:
            raise ValueError(f"{len(pointers)} pointers for N = {num_vars}")
        self.num_vars = num_vars
        self.num_checks = num_checks
        self.pointers = [int(p) for p in pointers]
        self.checks = [int(c) for c in checks]
        self.edges = len(self.checks)
        self.columns = [self.checks[self.pointers[j]:self.pointers[j + 1]] for j in range(num_vars)]

    @classmethod
    def from_columns(cls, num_vars, num_checks, columns, offset=0, filler=0):
        """Columns packed one after another from edge `offset`; the edges below it hold `filler`."""
        pointers = [offset]
        checks = [filler] * offset
        for column in columns:
            checks += [int(c) for c in column]
            pointers.append(len(checks))
        table = cls(num_vars, num_checks, pointers, checks)
        if commit_check(table, dict(n_max=1 << 16, m_max=1 << 16, e_max=1 << 16, weight_max=1 << 16))[0]:
            raise ValueError("columns repeat a check or leave 0 to M-1")
        return table

    @classmethod
    def from_matrix(cls, h, offset=0, filler=0):
        h = np.asarray(h, dtype=np.uint8)
        columns = [np.flatnonzero(h[:, j]).tolist() for j in range(h.shape[1])]
        return cls.from_columns(h.shape[1], h.shape[0], columns, offset, filler)

    def matrix(self):
        h = np.zeros((self.num_checks, self.num_vars), dtype=np.uint8)
        for j, column in enumerate(self.columns):
            h[column, j] = 1
        return h

    def words_spanned(self, j):
        weight = len(self.columns[j])
        if weight == 0:
            return 0
        start = self.pointers[j]
        return (start + weight - 1) // 4 - start // 4 + 1


# commit

def commit_check(table, limits):
    """Error code and location of the first commit fault, (0, 0) when the table commits."""
    n, m, e = table.num_vars, table.num_checks, table.edges
    if not 1 <= n <= limits["n_max"]:
        return ERR_N_RANGE, 0
    if not 1 <= m <= limits["m_max"]:
        return ERR_M_RANGE, 0
    if e > limits["e_max"]:
        return ERR_E_RANGE, 0
    p = table.pointers
    for j in range(n):
        if p[j + 1] < p[j]:
            return ERR_POINTER_ORDER, j
        if p[j + 1] > e:
            return ERR_POINTER_END, j
        if p[j + 1] - p[j] > limits["weight_max"]:
            return ERR_WEIGHT, j
        seen = set()
        for c in table.checks[p[j]:p[j + 1]]:
            if c >= m:
                return ERR_CHECK_RANGE, j
            if c in seen:
                return ERR_CHECK_REPEAT, j
            seen.add(c)
    if p[n] != e:
        return ERR_POINTER_END, n
    return ERR_NONE, 0


@dataclass
class Settings:
    threshold: int
    column_limit: int
    order: int


@dataclass
class Result:
    status: int
    error: int = ERR_NONE
    candidate: int = 0
    cost: int = 0
    columns_used: int = 0
    rank: int = 0
    rows_used: int = 0
    list_length: int = 0
    candidates: int = 0
    eligible: int = 0
    order_used: int = 0
    correction: np.ndarray = None
    bound: int = 0
    selection: list = field(default_factory=list)
    pivots: list = field(default_factory=list)
    nonpivots: list = field(default_factory=list)
    flips: list = field(default_factory=list)
    flipped: list = field(default_factory=list)

    @property
    def correction_follows(self):
        return self.status in (SUCCESS, UNCOVERED, UNSOLVABLE, INTERNAL)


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
    for j in np.flatnonzero(hard):
        r[table.columns[j]] ^= 1
    return r


# selection

def eligible_variables(reliability, threshold):
    return [j for j in range(len(reliability)) if reliability[j] <= threshold]


def select(reliability, threshold, column_limit):
    """Eligible variables, least reliable first, ties to the lower index, at most the column limit."""
    eligible = eligible_variables(reliability, threshold)
    eligible.sort(key=lambda j: (int(reliability[j]), j))
    return eligible[:column_limit]


# build

def build(table, selection, r, r_max):
    """Longest prefix of the list whose checks fit r_max rows, and its array augmented with r."""
    row_of_check = {}
    row_checks = []
    used = 0
    for j in selection:
        new_checks = [c for c in table.columns[j] if c not in row_of_check]
        if len(row_checks) + len(new_checks) > r_max:
            break
        for c in new_checks:
            row_of_check[c] = len(row_checks)
            row_checks.append(c)
        used += 1

    array = np.zeros((len(row_checks), used + 1), dtype=np.uint8)
    for k, j in enumerate(selection[:used]):
        for c in table.columns[j]:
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

    Returns the reduced array and the pivot row of every column (None for a column without a pivot).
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
    """Columns flipped by each candidate in number order: OSD-0, singles, then pairs."""
    first = nonpivots[:order]
    flips = [()]
    flips += [(q,) for q in first]
    flips += list(itertools.combinations(first, 2))
    return flips


def solve_candidate(reduced, pivot_row, flipped):
    x = np.zeros(reduced.shape[1] - 1, dtype=np.uint8)
    x[list(flipped)] = 1
    columns = [k for k, row in enumerate(pivot_row) if row is not None]
    rows = [pivot_row[k] for k in columns]
    x[columns] = (reduced[rows, -1] + reduced[np.ix_(rows, list(flipped))].sum(axis=1)) % 2
    return x


def cost(x, list_reliability):
    return int(np.dot(x.astype(np.int64), np.asarray(list_reliability, dtype=np.int64)))


def best_candidate(reduced, pivot_row, order, list_reliability):
    nonpivots = [k for k, row in enumerate(pivot_row) if row is None]
    flips = candidate_flips(order, nonpivots)
    best = None
    for number, flipped in enumerate(flips):
        x = solve_candidate(reduced, pivot_row, flipped)
        total = cost(x, list_reliability)
        if best is None or total < best[1]:
            best = (number, total, x)
    return best, nonpivots, flips


# cycle bound

def cycle_bound(table, hard, result, limits):
    n = table.num_vars
    start = 4
    walk = math.ceil(n / 64) + 8 + sum(table.words_spanned(j) + 1 for j in np.flatnonzero(hard))
    selection = math.ceil(n / 8) + 32
    visited = result.selection[:result.columns_used + 1]
    build_cycles = 12 + sum(2 * len(table.columns[j]) + table.words_spanned(j) + 2 for j in visited)
    if result.columns_used < result.list_length:
        build_cycles += limits["weight_max"]
    elimination = 2 * result.columns_used + 6
    candidates = limits["c_max"] + result.candidates + 16
    final = limits["c_max"] + 16 + sum(table.words_spanned(j) + 2 for j in result.flipped)
    output = math.ceil(n / 64) + 6

    if result.status == REJECTED:
        return BOUND_REJECTED
    total = start + walk + selection + build_cycles + output
    if result.status == UNCOVERED:
        return total
    total += elimination
    if result.status == UNSOLVABLE:
        return total
    return total + candidates + final


# job

def settings_error(settings, limits):
    if not 1 <= settings.column_limit <= limits["c_max"] or settings.order > limits["lambda_max"]:
        return ERR_SETTINGS
    return ERR_NONE


def run_job(table, syndrome, soft, settings, build_name="large", cross_check=True, limits=None):
    """Every result field of one job on a committed table, by the rules of the interface specification."""
    limits = limits or BUILDS[build_name]
    n = table.num_vars
    error = settings_error(settings, limits)
    if error:
        return Result(status=REJECTED, error=error, bound=BOUND_REJECTED)

    hard = hard_decisions(soft, n)
    reliability = reliabilities(soft, n)
    r = residual(table, syndrome, hard)
    selection = select(reliability, settings.threshold, settings.column_limit)
    used, row_checks, array = build(table, selection, r, limits["r_max"])
    listed = selection[:used]
    result = Result(status=SUCCESS, columns_used=used, rows_used=len(row_checks), list_length=len(selection),
                    eligible=len(eligible_variables(reliability, settings.threshold)),
                    correction=hard.copy(), selection=selection)

    if uncovered_checks(r, row_checks):
        result.status = UNCOVERED
        result.bound = cycle_bound(table, hard, result, limits)
        return result

    reduced, pivot_row = eliminate(array)
    if cross_check:
        galois_cross_check(array, reduced, pivot_row)
    result.rank = sum(row is not None for row in pivot_row)
    result.pivots = [k for k, row in enumerate(pivot_row) if row is not None]
    if not consistent(reduced, pivot_row):
        result.status = UNSOLVABLE
        result.bound = cycle_bound(table, hard, result, limits)
        return result

    (number, total, x), nonpivots, flips = best_candidate(reduced, pivot_row, settings.order,
                                                          reliability[listed])
    result.nonpivots = nonpivots
    result.order_used = min(settings.order, len(nonpivots))
    result.candidates = len(flips)
    result.flips = list(flips[number])
    result.candidate = number
    result.cost = total
    result.flipped = [listed[k] for k in np.flatnonzero(x)]
    result.correction = hard.copy()
    result.correction[result.flipped] ^= 1
    result.bound = cycle_bound(table, hard, result, limits)
    return result


# packet formats

def pack_bits(bits, width=64):
    bits = [int(b) for b in bits]
    count = math.ceil(len(bits) / width)
    return [sum(bits[width * w + i] << i for i in range(min(width, len(bits) - width * w))) for w in range(count)]


def pack_soft(soft):
    soft = [int(v) & 0xFF for v in soft]
    return [sum(soft[8 * b + i] << (8 * i) for i in range(min(8, len(soft) - 8 * b)))
            for b in range(math.ceil(len(soft) / 8))]


def pack_fields(values):
    values = [int(v) & 0xFFFF for v in values]
    return [sum(values[4 * a + i] << (16 * i) for i in range(min(4, len(values) - 4 * a)))
            for a in range(math.ceil(len(values) / 4))]


def header_beats(result, tag):
    beat0 = (tag & 0xFF) | (result.status << 8) | (int(result.correction_follows) << 12) | (result.error << 16)
    beat0 |= (result.candidate << 24) | (result.cost << 32) | (result.columns_used << 48) | (result.rank << 56)
    beat1 = result.rows_used | (result.list_length << 16) | (result.candidates << 24)
    beat1 |= (result.eligible << 32) | (result.order_used << 48)
    return beat0, beat1


def syndrome_of(table, correction):
    return (table.matrix().astype(np.int64) @ np.asarray(correction, dtype=np.int64)) % 2
