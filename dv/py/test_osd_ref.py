import glob
import itertools
import os

import galois
import numpy as np
import pytest

import gen_cases
import osd_cases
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
    table = osd_ref.Table.from_columns(2, 1, [[0], [0]])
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
    table = osd_ref.Table.from_columns(3, 6, [[0, 1], [2, 3, 4], [0]])
    limits = dict(TINY, r_max=3)
    result = osd_ref.run_job(table, np.zeros(6, dtype=np.uint8), [1, 2, 3], osd_ref.Settings(127, 3, 0),
                             limits=limits)
    assert result.columns_used == 1 and result.rows_used == 2


def test_prefix_exactly_full():
    table = osd_ref.Table.from_columns(3, 6, [[0, 1], [2], [3, 4, 5]])
    limits = dict(TINY, r_max=3)
    result = osd_ref.run_job(table, [1, 1, 1, 0, 0, 0], [1, 2, 3], osd_ref.Settings(127, 3, 0), limits=limits)
    assert result.columns_used == 2 and result.rows_used == 3
    assert result.status == osd_ref.SUCCESS
    assert result.correction.tolist() == [1, 1, 0]


def test_uncovered_and_unsolvable():
    table = osd_ref.Table.from_columns(3, 3, [[0, 1], [0, 1], [2]])
    settings = osd_ref.Settings(10, 2, 0)
    uncovered = osd_ref.run_job(table, [0, 0, 1], [1, 2, 50], settings)
    assert uncovered.status == osd_ref.UNCOVERED
    assert uncovered.correction.tolist() == [0, 0, 0]
    unsolvable = osd_ref.run_job(table, [1, 0, 0], [1, -2, 50], settings)
    assert unsolvable.status == osd_ref.UNSOLVABLE
    assert unsolvable.rank == 1
    assert unsolvable.correction.tolist() == [0, 1, 0]


def test_weight_zero_column_holds_no_pivot():
    table = osd_ref.Table.from_columns(3, 2, [[], [0], [0, 1]])
    result = osd_ref.run_job(table, [1, 1], [0, 1, 2], osd_ref.Settings(127, 3, 1))
    assert result.pivots == [1, 2]
    assert result.status == osd_ref.SUCCESS
    assert result.correction.tolist() == [0, 0, 1]


def test_settings_beyond_build_are_rejected():
    table = osd_ref.Table.from_columns(2, 1, [[0], [0]])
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


# result fields and formats

def test_fields_a_failure_leaves_zero():
    table = osd_ref.Table.from_columns(3, 3, [[0, 1], [0, 1], [2]])
    settings = osd_ref.Settings(10, 2, 4)
    uncovered = osd_ref.run_job(table, [0, 0, 1], [1, 2, 50], settings)
    assert (uncovered.columns_used, uncovered.rows_used, uncovered.list_length, uncovered.eligible) == (2, 2, 2, 2)
    assert (uncovered.rank, uncovered.candidate, uncovered.cost, uncovered.candidates, uncovered.order_used) == \
        (0, 0, 0, 0, 0)
    unsolvable = osd_ref.run_job(table, [1, 0, 0], [1, -2, 50], settings)
    assert unsolvable.rank == 1
    assert (unsolvable.candidate, unsolvable.cost, unsolvable.candidates, unsolvable.order_used) == (0, 0, 0, 0)
    rejected = osd_ref.run_job(table, [1, 0, 0], [1, -2, 50], osd_ref.Settings(10, 2, 17))
    assert (rejected.status, rejected.error, rejected.bound) == (osd_ref.REJECTED, 0x02, 8)
    assert not rejected.correction_follows and unsolvable.correction_follows


def test_zero_residual_is_success_with_hard_decisions():
    rng = np.random.default_rng(SEED + 6)
    table, h = random_table(rng, 30, 12)
    soft = rng.integers(-128, 128, 30)
    syndrome = parity(h, (soft < 0).astype(np.int64))
    result = osd_ref.run_job(table, syndrome, soft, osd_ref.Settings(127, 12, 16), limits=TINY)
    assert result.status == osd_ref.SUCCESS
    assert (result.candidate, result.cost) == (0, 0)
    assert np.array_equal(result.correction, (soft < 0).astype(np.uint8))
    empty = osd_ref.run_job(table, np.zeros(12, dtype=np.uint8), np.full(30, 100), osd_ref.Settings(10, 12, 0), limits=TINY)
    assert (empty.status, empty.list_length, empty.columns_used, empty.rows_used) == (osd_ref.SUCCESS, 0, 0, 0)


def test_candidate_count_and_order_used():
    rng = np.random.default_rng(SEED + 7)
    seen = set()
    for _ in range(200):
        table, h = random_table(rng, 12, 5, 0.4)
        syndrome, soft = random_job(rng, table, h)
        order = int(rng.integers(0, 17))
        result = osd_ref.run_job(table, syndrome, soft, osd_ref.Settings(127, 12, order), limits=TINY)
        if result.status != osd_ref.SUCCESS:
            continue
        free = result.columns_used - result.rank
        count = min(order, free)
        assert result.order_used == count
        assert result.candidates == 1 + count + count * (count - 1) // 2
        seen.add(count)
    assert len(seen) > 3


def test_header_beats():
    result = osd_ref.Result(status=osd_ref.SUCCESS, candidate=137, cost=16256, columns_used=128, rank=120,
                            rows_used=256, list_length=128, candidates=137, eligible=4096, order_used=16)
    beat0, beat1 = osd_ref.header_beats(result, 0xA5)
    assert beat0 == 0xA5 | 1 << 12 | 137 << 24 | 16256 << 32 | 128 << 48 | 120 << 56
    assert beat1 == 256 | 128 << 16 | 137 << 24 | 4096 << 32 | 16 << 48
    assert beat0 >> 64 == 0 and beat1 >> 56 == 0
    rejected = osd_ref.Result(status=osd_ref.REJECTED, error=0x16)
    assert osd_ref.header_beats(rejected, 3) == (3 | 5 << 8 | 0x16 << 16, 0)


def test_packing():
    assert osd_ref.pack_soft([-1, 2, -128, 127, 0, 0, 0, 0, 5]) == [0x000000007F80_02FF, 0x05]
    assert osd_ref.pack_bits([1] + [0] * 63 + [0, 1]) == [1, 2]
    assert osd_ref.pack_fields([1, 2, 3, 4, 0xFFFF]) == [0x0004000300020001, 0xFFFF]


# cycle bound

def test_bound_at_the_large_limits():
    # 128 weight-16 columns from edge 1, so every column starts at 1 mod 4 and spans 5 words
    columns = [[(16 * j + i) % 2048 for i in range(16)] for j in range(128)] + [[] for _ in range(4096 - 128)]
    table = osd_ref.Table.from_columns(4096, 2048, columns, offset=1)
    assert all(table.pointers[j] % 4 == 1 and table.words_spanned(j) == 5 for j in range(128))
    result = osd_ref.Result(status=osd_ref.SUCCESS, columns_used=128, list_length=128, candidates=137,
                            selection=list(range(128)), flipped=list(range(128)))
    hard = np.zeros(4096, dtype=np.uint8)
    residual_term = 64 + 8
    assert osd_ref.cycle_bound(table, hard, result, osd_ref.BUILDS["large"]) == 7205 + residual_term


def test_bound_terms_by_status():
    # list 0, 1, 2: column 2 overflows r_max 3 and is visited by the build
    table = osd_ref.Table.from_columns(4, 6, [[0, 1], [2], [3, 4, 5], []], offset=3, filler=0xFFFF)
    limits = dict(TINY, r_max=3, c_max=8)
    assert [table.words_spanned(j) for j in range(4)] == [2, 1, 2, 0]
    soft = [-1, 2, 3, -90]
    hard_term = (2 + 1) + (0 + 1)
    start, walk, select, result_term = 4, 1 + 8 + hard_term, 1 + 32, 1 + 6
    build_term = 12 + (4 + 2 + 2) + (2 + 1 + 2) + (6 + 2 + 2) + 16
    uncovered = osd_ref.run_job(table, [0, 0, 0, 1, 0, 0], soft, osd_ref.Settings(50, 3, 1), limits=limits)
    assert uncovered.status == osd_ref.UNCOVERED
    assert uncovered.bound == start + walk + select + build_term + result_term
    success = osd_ref.run_job(table, [1, 1, 1, 0, 0, 0], soft, osd_ref.Settings(50, 3, 1), limits=limits)
    assert success.status == osd_ref.SUCCESS and success.flipped == [1]
    elimination, candidates, final = 2 * 2 + 6, 8 + 1 + 16, 8 + 16 + (1 + 2)
    assert success.bound == start + walk + select + build_term + result_term + elimination + candidates + final


# commit

def test_commit_faults_in_order():
    limits = osd_ref.BUILDS["small"]

    def table(n, m, pointers, checks):
        return osd_ref.Table(n, m, pointers, checks)

    assert osd_ref.commit_check(table(2, 2, [0, 1, 2], [0, 1]), limits) == (0, 0)
    assert osd_ref.commit_check(table(1025, 2, [0] * 1026, []), limits) == (0x10, 0)
    assert osd_ref.commit_check(table(2, 513, [0, 1, 2], [0, 1]), limits) == (0x11, 0)
    assert osd_ref.commit_check(table(1, 1, [0, 4097], [0] * 4097), limits) == (0x12, 0)
    assert osd_ref.commit_check(table(2, 2, [1, 0, 2], [0, 1]), limits) == (0x13, 0)
    assert osd_ref.commit_check(table(2, 2, [0, 1, 3], [0, 1]), limits) == (0x14, 1)
    assert osd_ref.commit_check(table(1, 20, [0, 17], list(range(17))), limits) == (0x15, 0)
    assert osd_ref.commit_check(table(2, 2, [0, 1, 2], [0, 2]), limits) == (0x16, 1)
    assert osd_ref.commit_check(table(2, 2, [0, 2, 3], [1, 1, 0]), limits) == (0x17, 0)
    assert osd_ref.commit_check(table(2, 2, [0, 1, 1], [0, 1]), limits) == (0x14, 2)
    assert osd_ref.commit_check(table(1, 2, [2, 3], [0xFFFF, 7, 1]), limits) == (0, 0)


def test_edges_below_first_pointer_take_no_part():
    rng = np.random.default_rng(SEED + 8)
    for _ in range(30):
        h = (rng.random((7, 15)) < 0.3).astype(np.uint8)
        plain = osd_ref.Table.from_matrix(h)
        shifted = osd_ref.Table.from_matrix(h, offset=int(rng.integers(1, 4)), filler=0xFFFF)
        syndrome, soft = random_job(rng, plain, h)
        settings = osd_ref.Settings(127, 12, 4)
        first = osd_ref.run_job(plain, syndrome, soft, settings, limits=TINY)
        second = osd_ref.run_job(shifted, syndrome, soft, settings, limits=TINY)
        assert (first.status, first.candidate, first.cost) == (second.status, second.candidate, second.cost)
        assert np.array_equal(first.correction, second.correction)


def test_constants_match_the_shared_header():
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "chv_osd_defs.vh")
    defines = {}
    with open(path) as source:
        for line in source:
            fields = line.split()
            if len(fields) >= 3 and fields[0] == "`define":
                value = fields[2].split("'")[-1]
                base = {"h": 16, "d": 10}.get(value[0], 10)
                digits = value[1:] if value[0] in "hd" else value
                if digits.isalnum():
                    defines[fields[1]] = int(digits, base)
    codes = {"SUCCESS": "ST_SUCCESS", "UNCOVERED": "ST_UNCOVERED", "UNSOLVABLE": "ST_UNSOLVABLE",
             "INTERNAL": "ST_INTERNAL", "ABORTED": "ST_ABORTED", "REJECTED": "ST_REJECTED",
             "BOUND_REJECTED": "BOUND_REJECTED"}
    codes.update({name: name for name in dir(osd_ref) if name.startswith("ERR_")})
    for name, define in codes.items():
        assert defines["CHV_OSD_" + define] == getattr(osd_ref, name), name
    assert defines["CHV_OSD_COL_WEIGHT_MAX"] == osd_ref.BUILDS["large"]["weight_max"]
    assert defines["CHV_OSD_LAMBDA_MAX"] == osd_ref.BUILDS["large"]["lambda_max"]


# committed case files

CASE_ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
CASE_FILES = sorted(glob.glob(os.path.join(CASE_ROOT, "osd_*.txt")))
RESULT_NAMES = ["status", "error", "candidate", "cost", "columns_used", "rank", "rows_used", "list_length",
                "candidates", "eligible", "order_used", "bound"]


def test_case_files_exist():
    names = {os.path.basename(path) for path in CASE_FILES}
    expected = {f"osd_{name}.txt" for name in osd_cases.RANDOM_CASES}
    for name, _, _, rates, _ in osd_cases.BP_CASES:
        expected |= {f"osd_{name}_{gen_cases.rate_label(rate)}.txt" for rate in rates}
    assert expected <= names


@pytest.mark.parametrize("path", CASE_FILES, ids=os.path.basename)
def test_case_file_matches_reference(path):
    with open(path) as source:
        assert source.readline().startswith("# generated by python3 dv/py/osd_cases.py")
    case = osd_cases.read_case(path)
    table = case["table"]
    h = table.matrix()
    commits = [osd_ref.commit_check(table, osd_ref.BUILDS[build]) for build in ("large", "small")]
    assert case["commit"] == [commits[0][0], commits[0][1], commits[1][0], commits[1][1]]
    for number, job in enumerate(case["jobs"]):
        hard = (job["soft"] < 0).astype(np.uint8)
        for settings, results in job["runs"]:
            for build, values in results.items():
                stored = dict(zip(RESULT_NAMES, values[:12]))
                correction = values[12]
                if commits[build == "small"][0]:
                    assert (stored["status"], stored["error"]) == (osd_ref.REJECTED, commits[build == "small"][0])
                    continue
                # pad bits and bytes as sent must give the same result
                result = osd_ref.run_job(table, job["padded_syndrome"], job["padded_soft"], settings, build,
                                         cross_check=number % 4 == 0)
                assert {name: getattr(result, name) for name in RESULT_NAMES} == stored, (number, build)
                if result.correction_follows:
                    assert np.array_equal(result.correction, correction)
                if stored["status"] == osd_ref.SUCCESS:
                    assert np.array_equal(parity(h, correction), job["syndrome"])
                elif stored["status"] in (osd_ref.UNCOVERED, osd_ref.UNSOLVABLE):
                    assert np.array_equal(correction, hard)
                else:
                    assert not correction.any()


def test_case_files_cover_the_corners():
    seen = set()
    for path in CASE_FILES:
        case = osd_cases.read_case(path)
        table = case["table"]
        n, m = table.num_vars, table.num_checks
        seen.add("n_not_8" if n % 8 else "n_8")
        seen.add("m_not_64" if m % 64 else "m_64")
        if table.pointers[0] % 4:
            seen.add("offset")
        if case["commit"][2]:
            seen.add("small_commit_fails")
        for job in case["jobs"]:
            soft = job["soft"]
            if (soft == -128).any():
                seen.add("minus128")
            if (soft == 0).sum() > n // 10:
                seen.add("erasures")
            if np.unique(np.abs(soft)).size == 1:
                seen.add("equal")
            if (soft < 0).all():
                seen.add("all_h_one")
            if not job["syndrome"].any():
                seen.add("zero_syndrome")
            if job["padded_syndrome"][m:].any() or job["padded_soft"][n:].any():
                seen.add("pad_content")
            for settings, results in job["runs"]:
                for build, values in results.items():
                    stored = dict(zip(RESULT_NAMES, values[:12]))
                    seen.add(("status", stored["status"], build))
                    if stored["status"] == osd_ref.REJECTED:
                        seen.add(("error", stored["error"], build))
                    if stored["columns_used"] < stored["list_length"]:
                        seen.add(("prefix", build))
                    if stored["rows_used"] == osd_ref.BUILDS[build]["r_max"]:
                        seen.add(("rows_full", build))
                    if stored["status"] == osd_ref.SUCCESS and stored["candidate"] > stored["order_used"]:
                        seen.add(("pair", build))
                    if stored["status"] == osd_ref.SUCCESS and 0 < stored["candidate"] <= stored["order_used"]:
                        seen.add(("single", build))
                    if stored["candidates"] == 137:
                        seen.add(("all_137", build))
    wanted = {"n_not_8", "m_not_64", "offset", "small_commit_fails", "minus128", "erasures", "equal",
              "all_h_one", "zero_syndrome", "pad_content", ("all_137", "large")}
    for build in ("large", "small"):
        wanted |= {("status", status, build) for status in (0, 1, 2, 5)}
        wanted |= {("error", 0x02, build), ("prefix", build), ("rows_full", build), ("pair", build),
                   ("single", build)}
    assert wanted <= seen, sorted(map(str, wanted - seen))
