import itertools
import os

import galois
import numpy as np
import pytest

import osd_ref

GF2 = galois.GF(2)
SEED = int(os.environ.get("CHV_SEED", "1"))
TINY = dict(n_max=64, m_max=64, e_max=1024, weight_max=16, c_max=12, r_max=64, lambda_max=16)


def rank(matrix):
    matrix = np.asarray(matrix, dtype=np.uint8)
    if matrix.size == 0:
        return 0
    return int(np.linalg.matrix_rank(GF2(matrix)))


def random_table(rng, num_vars, num_checks, density=0.35):
    h = (rng.random((num_checks, num_vars)) < density).astype(np.uint8)
    return osd_ref.Table.from_matrix(h), h


def random_job(rng, table, h, error_rate=0.3):
    error = (rng.random(table.num_vars) < error_rate).astype(np.int64)
    syndrome = (h.astype(np.int64) @ error) % 2
    soft = rng.integers(-128, 128, table.num_vars)
    return syndrome, soft


def parity(h, x):
    return (h.astype(np.int64) @ np.asarray(x, dtype=np.int64)) % 2


# brute force from the matrix alone

def expected_selection(soft, threshold, limit):
    magnitude = np.minimum(np.abs(np.asarray(soft, dtype=np.int64)), 127)
    order = np.lexsort((np.arange(magnitude.size), magnitude))
    return [int(v) for v in order if magnitude[v] <= threshold][:limit]


def expected_prefix(h, selection, r_max):
    used = 0
    for length in range(1, len(selection) + 1):
        touched = np.flatnonzero(h[:, selection[:length]].any(axis=1))
        if touched.size > r_max:
            break
        used = length
    return used


def greedy_pivots(sub):
    pivots = []
    for k in range(sub.shape[1]):
        if rank(sub[:, pivots + [k]]) > len(pivots):
            pivots.append(k)
    return pivots


def all_solutions(sub, r):
    columns = sub.shape[1]
    found = []
    for bits in itertools.product((0, 1), repeat=columns):
        x = np.array(bits, dtype=np.int64)
        if np.array_equal(parity(sub, x), r):
            found.append(x)
    return found


def brute_force(h, syndrome, soft, settings, limits):
    soft = np.asarray(soft, dtype=np.int64)
    hard = (soft < 0).astype(np.int64)
    magnitude = np.minimum(np.abs(soft), 127)
    r = (np.asarray(syndrome) + parity(h, hard)) % 2
    selection = expected_selection(soft, settings.threshold, settings.column_limit)
    used = expected_prefix(h, selection, limits["r_max"])
    listed = selection[:used]
    sub = h[:, listed]
    rows_used = int(np.flatnonzero(sub.any(axis=1)).size)
    outside = ~sub.any(axis=1)
    if (r[outside] == 1).any():
        return dict(status=osd_ref.UNCOVERED, used=used, rows=rows_used, correction=hard)
    pivots = greedy_pivots(sub)
    solutions = all_solutions(sub, r)
    if not solutions:
        return dict(status=osd_ref.UNSOLVABLE, used=used, rows=rows_used, rank=len(pivots), correction=hard)
    nonpivots = [k for k in range(used) if k not in pivots]
    first = nonpivots[:settings.order]
    subsets = [()] + [(a,) for a in first] + list(itertools.combinations(first, 2))
    costs = []
    chosen = []
    for subset in subsets:
        matches = [x for x in solutions
                   if all(x[k] == (k in subset) for k in nonpivots)]
        assert len(matches) == 1
        x = matches[0]
        chosen.append(x)
        costs.append(int(x @ magnitude[listed]))
    best = int(np.argmin(costs))
    correction = hard.copy()
    correction[listed] ^= chosen[best]
    return dict(status=osd_ref.SUCCESS, used=used, rows=rows_used, rank=len(pivots), candidate=best,
                cost=costs[best], correction=correction, solutions=solutions, listed=listed,
                magnitude=magnitude, nonpivots=nonpivots)


# ties, pads and the prefix rule

def test_equal_cost_keeps_osd0():
    table = osd_ref.Table(2, 1, [[0], [0]])
    result = osd_ref.run_job(table, [1], [5, 5], osd_ref.Settings(127, 2, 1))
    assert result.status == osd_ref.SUCCESS
    assert result.candidate == 0 and result.cost == 5
    assert result.correction.tolist() == [1, 0]


def test_equal_cost_keeps_single_before_pair():
    # candidate costs are 10, 9, 10 and 9 for osd-0, singles of list 2 and 4, and their pair
    h = np.array([[1, 0, 1, 1, 1], [0, 0, 1, 1, 0], [1, 1, 0, 1, 1]], dtype=np.uint8)
    table = osd_ref.Table.from_matrix(h)
    soft = [5, 4, 2, 3, 5]
    settings = osd_ref.Settings(127, 5, 3)
    result = osd_ref.run_job(table, [1, 0, 0], soft, settings)
    expected = brute_force(h, [1, 0, 0], soft, settings, TINY)
    assert result.selection == [2, 3, 1, 0, 4]
    assert result.nonpivots == [2, 4]
    assert (result.candidate, result.cost) == (1, 9)
    assert (expected["candidate"], expected["cost"]) == (1, 9)
    assert np.array_equal(result.correction, expected["correction"])


def test_pair_wins_in_lexicographic_place():
    h = np.array([[1, 1, 0, 0, 1, 0, 0, 0], [0, 1, 0, 1, 1, 0, 1, 0],
                  [1, 1, 0, 0, 1, 1, 0, 1], [0, 0, 1, 1, 1, 0, 1, 1]], dtype=np.uint8)
    table = osd_ref.Table.from_matrix(h)
    soft = [28, 32, 28, -11, 28, 26, 28, -29]
    settings = osd_ref.Settings(127, 8, 4)
    result = osd_ref.run_job(table, [1, 0, 1, 0], soft, settings)
    expected = brute_force(h, [1, 0, 1, 0], soft, settings, TINY)
    assert result.nonpivots == [4, 5, 6, 7]
    assert (result.candidate, result.flips, result.cost) == (6, [4, 6], 57)
    assert (expected["candidate"], expected["cost"]) == (6, 57)
    assert np.array_equal(result.correction, expected["correction"])


def test_order_takes_first_nonpivot_columns():
    h = np.array([[0, 1, 1, 1, 0, 1, 1, 1, 1], [0, 0, 1, 1, 0, 0, 1, 1, 1],
                  [1, 1, 0, 1, 0, 0, 1, 0, 0], [0, 1, 0, 1, 1, 1, 0, 1, 1]], dtype=np.uint8)
    table = osd_ref.Table.from_matrix(h)
    soft = [-21, 29, -38, 28, 4, 31, 25, -39, -34]
    settings = osd_ref.Settings(127, 9, 2)
    result = osd_ref.run_job(table, [1, 0, 1, 0], soft, settings)
    expected = brute_force(h, [1, 0, 1, 0], soft, settings, TINY)
    assert result.nonpivots == [3, 5, 6, 7, 8]
    assert (result.candidate, result.flips, result.cost) == (1, [3], 57)
    assert (expected["candidate"], expected["cost"]) == (1, 57)
    assert np.array_equal(result.correction, expected["correction"])


def test_equal_magnitudes_select_by_index():
    rng = np.random.default_rng(SEED)
    table, h = random_table(rng, 40, 20)
    soft = np.where(rng.random(40) < 0.5, -6, 6)
    result = osd_ref.run_job(table, np.zeros(20, dtype=np.uint8), soft, osd_ref.Settings(6, 12, 0), limits=TINY)
    assert result.selection[:result.columns_used] == list(range(result.columns_used))


def test_minus_128_reads_as_minus_127():
    rng = np.random.default_rng(SEED + 1)
    for _ in range(50):
        table, h = random_table(rng, 16, 8)
        syndrome, soft = random_job(rng, table, h)
        soft[rng.integers(0, 16, 4)] = -128
        clipped = np.where(soft == -128, -127, soft)
        settings = osd_ref.Settings(127, 12, 4)
        first = osd_ref.run_job(table, syndrome, soft, settings, limits=TINY)
        second = osd_ref.run_job(table, syndrome, clipped, settings, limits=TINY)
        assert (first.status, first.selection, first.candidate, first.cost) == \
            (second.status, second.selection, second.candidate, second.cost)
        assert np.array_equal(first.correction, second.correction)


def test_pad_content_is_ignored():
    rng = np.random.default_rng(SEED + 2)
    limits = dict(TINY, c_max=64, r_max=128)
    statuses = []
    for num_vars, num_checks in [(13, 7), (21, 9), (63, 65), (50, 3)] * 3:
        table, h = random_table(rng, num_vars, num_checks, density=0.15)
        syndrome, soft = random_job(rng, table, h, 0.1)
        pad_vars = -num_vars % 8
        pad_checks = -num_checks % 64
        noisy_soft = np.concatenate([soft, rng.choice([-128, -1, 0], pad_vars)])
        noisy_syndrome = np.concatenate([syndrome, np.ones(pad_checks, dtype=np.int64)])
        settings = osd_ref.Settings(127, 64, 3)
        clean = osd_ref.run_job(table, syndrome, soft, settings, limits=limits)
        noisy = osd_ref.run_job(table, noisy_syndrome, noisy_soft, settings, limits=limits)
        assert all(v < num_vars for v in noisy.selection)
        assert noisy.correction.size == num_vars
        assert (clean.status, clean.selection, clean.cost) == (noisy.status, noisy.selection, noisy.cost)
        assert np.array_equal(clean.correction, noisy.correction)
        statuses.append(clean.status)
    assert osd_ref.SUCCESS in statuses


def test_prefix_stops_at_first_column_that_does_not_fit():
    # list order 0, 1, 2: column 1 needs rows 2 to 4, so column 2 stays out though it would fit
    table = osd_ref.Table(3, 6, [[0, 1], [2, 3, 4], [0]])
    limits = dict(TINY, r_max=3)
    result = osd_ref.run_job(table, np.zeros(6, dtype=np.uint8), [1, 2, 3], osd_ref.Settings(127, 3, 0),
                             limits=limits)
    assert result.columns_used == 1 and result.rows_used == 2


def test_prefix_exactly_full():
    table = osd_ref.Table(3, 6, [[0, 1], [2], [3, 4, 5]])
    limits = dict(TINY, r_max=3)
    result = osd_ref.run_job(table, [1, 1, 1, 0, 0, 0], [1, 2, 3], osd_ref.Settings(127, 3, 0), limits=limits)
    assert result.columns_used == 2 and result.rows_used == 3
    assert result.status == osd_ref.SUCCESS
    assert result.correction.tolist() == [1, 1, 0]


def test_uncovered_and_unsolvable():
    table = osd_ref.Table(3, 3, [[0, 1], [0, 1], [2]])
    settings = osd_ref.Settings(10, 2, 0)
    uncovered = osd_ref.run_job(table, [0, 0, 1], [1, 2, 50], settings)
    assert uncovered.status == osd_ref.UNCOVERED
    assert uncovered.correction.tolist() == [0, 0, 0]
    unsolvable = osd_ref.run_job(table, [1, 0, 0], [1, -2, 50], settings)
    assert unsolvable.status == osd_ref.UNSOLVABLE
    assert unsolvable.rank == 1
    assert unsolvable.correction.tolist() == [0, 1, 0]


def test_weight_zero_column_holds_no_pivot():
    table = osd_ref.Table(3, 2, [[], [0], [0, 1]])
    result = osd_ref.run_job(table, [1, 1], [0, 1, 2], osd_ref.Settings(127, 3, 1))
    assert result.pivots == [1, 2]
    assert result.status == osd_ref.SUCCESS
    assert result.correction.tolist() == [0, 0, 1]


def test_settings_beyond_build_are_rejected():
    table = osd_ref.Table(2, 1, [[0], [0]])
    for build, limits in osd_ref.BUILDS.items():
        for settings in [osd_ref.Settings(127, 0, 0), osd_ref.Settings(127, limits["c_max"] + 1, 0),
                         osd_ref.Settings(127, 1, limits["lambda_max"] + 1)]:
            assert osd_ref.run_job(table, [1], [1, 2], settings, build).status == osd_ref.REJECTED
        assert osd_ref.run_job(table, [1], [1, 2], osd_ref.Settings(127, limits["c_max"], 16), build).status \
            == osd_ref.SUCCESS


# brute force over every subset

@pytest.mark.parametrize("order", [0, 1, 2, 3, 16])
def test_against_brute_force(order):
    rng = np.random.default_rng([SEED, order])
    counts = {}
    for trial in range(150):
        num_vars = int(rng.integers(3, 14))
        num_checks = int(rng.integers(1, 8))
        table, h = random_table(rng, num_vars, num_checks, density=float(rng.uniform(0.15, 0.6)))
        syndrome, soft = random_job(rng, table, h, float(rng.uniform(0, 0.5)))
        if trial % 5 == 0:
            syndrome = rng.integers(0, 2, num_checks)
        if trial % 7 == 0:
            soft = np.where(soft < 0, -3, 3) * rng.integers(0, 2, num_vars)
        limits = dict(TINY, r_max=int(rng.integers(1, num_checks + 1)))
        settings = osd_ref.Settings(int(rng.integers(0, 128)), int(rng.integers(1, 13)), order)
        expected = brute_force(h, syndrome, soft, settings, limits)
        result = osd_ref.run_job(table, syndrome, soft, settings, limits=limits)
        counts[expected["status"]] = counts.get(expected["status"], 0) + 1

        assert result.status == expected["status"]
        assert result.columns_used == expected["used"]
        assert result.rows_used == expected["rows"]
        assert np.array_equal(result.correction, expected["correction"])
        if expected["status"] == osd_ref.UNCOVERED:
            continue
        assert result.rank == expected["rank"]
        if expected["status"] != osd_ref.SUCCESS:
            continue
        assert np.array_equal(parity(h, result.correction), np.asarray(syndrome) % 2)
        assert (result.candidate, result.cost) == (expected["candidate"], expected["cost"])

        # every solution is a candidate when there are at most two non-pivot columns
        if len(expected["nonpivots"]) <= min(order, 2) or (order >= len(expected["nonpivots"]) and
                                                           len(expected["nonpivots"]) <= 2):
            lowest = min(int(x @ expected["magnitude"][expected["listed"]]) for x in expected["solutions"])
            assert result.cost == lowest
    assert all(counts.get(status, 0) > 0 for status in (osd_ref.SUCCESS, osd_ref.UNCOVERED, osd_ref.UNSOLVABLE))


def test_optimal_when_order_covers_every_nonpivot():
    rng = np.random.default_rng(SEED + 3)
    checked = 0
    for _ in range(300):
        table, h = random_table(rng, 6, 4, 0.5)
        syndrome, soft = random_job(rng, table, h)
        result = osd_ref.run_job(table, syndrome, soft, osd_ref.Settings(127, 6, 16), limits=TINY)
        if result.status != osd_ref.SUCCESS or len(result.nonpivots) > 2:
            continue
        magnitude = np.minimum(np.abs(soft), 127)
        hard = (soft < 0).astype(np.int64)
        r = (syndrome + parity(h, hard)) % 2
        lowest = min(int(x @ magnitude) for x in all_solutions(h, r))
        assert result.cost == lowest
        checked += 1
    assert checked > 50


# elimination against galois

def test_elimination_matches_galois():
    rng = np.random.default_rng(SEED + 4)
    for _ in range(100):
        rows, columns = int(rng.integers(1, 30)), int(rng.integers(1, 30))
        array = (rng.random((rows, columns + 1)) < 0.3).astype(np.uint8)
        reduced, pivot_row = osd_ref.eliminate(array)
        assert sum(p is not None for p in pivot_row) == rank(array[:, :columns])
        pivots = [k for k, p in enumerate(pivot_row) if p is not None]
        assert pivots == greedy_pivots(array[:, :columns])
        assert osd_ref.consistent(reduced, pivot_row) == (rank(array) == rank(array[:, :columns]))
        osd_ref.galois_cross_check(array, reduced, pivot_row)


def test_galois_cross_check_can_fail():
    array = np.array([[1, 1, 0, 1], [0, 1, 1, 0], [1, 0, 1, 1]], dtype=np.uint8)
    reduced, pivot_row = osd_ref.eliminate(array)
    broken = reduced.copy()
    broken[pivot_row[0], -1] ^= 1
    with pytest.raises(AssertionError):
        osd_ref.galois_cross_check(array, broken, pivot_row)
    with pytest.raises(AssertionError):
        osd_ref.galois_cross_check(array, reduced, [pivot_row[0], None, pivot_row[2]])


def test_success_satisfies_syndrome_on_windows():
    import codes
    window = codes.Window(codes.make_code("bb72"), 2)
    h = window.matrix()
    table = osd_ref.Table.from_matrix(h)
    rng = np.random.default_rng(SEED + 5)
    successes = 0
    for build in osd_ref.BUILDS:
        for _ in range(20):
            error = (rng.random(table.num_vars) < 0.05).astype(np.int64)
            syndrome = parity(h, error)
            soft = rng.integers(-128, 128, table.num_vars)
            result = osd_ref.run_job(table, syndrome, soft,
                                     osd_ref.Settings(127, osd_ref.BUILDS[build]["c_max"], 8), build)
            if result.status == osd_ref.SUCCESS:
                successes += 1
                assert np.array_equal(parity(h, result.correction), syndrome)
            else:
                assert np.array_equal(result.correction, (soft < 0).astype(np.uint8))
    assert successes > 0
