import glob
import os

import numpy as np
import pytest

import casefiles
import codes
import gen_cases
import minsum

CASE_ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
BUILDS = {64: dict(n=4096, m=2048, e=16384, w=320, cpw=16), 16: dict(n=1024, m=512, e=4096, w=512, cpw=4)}
KNOWN_K = {"bb72": 12, "bb144": 12, "hgp_rep10": 2}
CASE_NAMES = [case[0] for case in gen_cases.CASES]


def table_matrix(rows, num_vars, num_checks):
    h = np.zeros((num_checks, num_vars), dtype=np.int64)
    for row in rows:
        for check, cols in row:
            h[check, cols] = 1
    return h


@pytest.mark.parametrize("name", sorted(KNOWN_K))
def test_code_commutes_and_rank(name):
    code = codes.make_code(name)
    assert not ((code.hx.astype(np.int64) @ code.hz.T) % 2).any()
    assert code.n - codes.gf2_rank(code.hx) - codes.gf2_rank(code.hz) == KNOWN_K[name]
    assert not ((code.hx.astype(np.int64) @ code.logical_z.T) % 2).any()
    assert codes.gf2_rank(np.vstack([code.hz, code.logical_z])) == code.rank_z + KNOWN_K[name]


def test_broken_code_is_refused():
    hx, hz = codes.bb_code(6, 6)
    hz = hz.copy()
    hz[0, 0] ^= 1
    with pytest.raises(ValueError):
        codes.Code("broken", hx, hz, 12, (6, 6))


@pytest.mark.parametrize("name", CASE_NAMES)
@pytest.mark.parametrize("lanes", sorted(BUILDS))
def test_table_rules(name, lanes):
    build = BUILDS[lanes]
    num_vars, num_checks, table_lanes, rows, ends = casefiles.read_table(
        os.path.join(CASE_ROOT, name, f"table_l{lanes}.txt"))
    assert table_lanes == lanes
    assert num_vars <= build["n"] and num_checks <= build["m"] and len(rows) <= build["w"]
    assert sum(len(cols) for row in rows for _, cols in row) <= build["e"]
    assert ends[-1] == 1
    seen_checks = []
    layer = set()
    for row, end in zip(rows, ends):
        assert 1 <= len(row) <= build["cpw"]
        slots = [v for _, cols in row for v in cols]
        assert len(slots) <= lanes
        assert all(1 <= len(cols) <= 16 for _, cols in row)
        assert all(0 <= v < num_vars for v in slots)
        assert len({v % lanes for v in slots}) == len(slots)
        assert not layer & set(slots)
        layer = set() if end else layer | set(slots)
        seen_checks += [check for check, _ in row]
    assert sorted(seen_checks) == list(range(num_checks))


def split_case(folder):
    """A case packed for each build apart has its own logicals and job files per build."""
    return os.path.exists(os.path.join(folder, "logicals_l64.txt"))


@pytest.mark.parametrize("name", CASE_NAMES)
def test_tables_share_order_and_matrix(name):
    folder = os.path.join(CASE_ROOT, name)
    big = casefiles.read_table(os.path.join(folder, "table_l64.txt"))
    small = casefiles.read_table(os.path.join(folder, "table_l16.txt"))
    if not split_case(folder):
        assert big[:2] == small[:2]
        assert [c for row in big[3] for c, _ in row] == [c for row in small[3] for c, _ in row]
        assert np.array_equal(table_matrix(big[3], *big[:2]), table_matrix(small[3], *small[:2]))
        return
    assert big[1] == small[1]
    for path in sorted(glob.glob(os.path.join(folder, "jobs_*_l64.txt"))):
        jobs_big = casefiles.read_jobs(path)["jobs"]
        jobs_small = casefiles.read_jobs(path.replace("_l64.txt", "_l16.txt"))["jobs"]
        assert len(jobs_big) == len(jobs_small)
        for one, other in zip(jobs_big, jobs_small):
            assert np.array_equal(one[0], other[0])


def build_files(folder):
    """Table, logicals and job files that belong together, one set a build or one shared set."""
    if not split_case(folder):
        shared = [p for p in glob.glob(os.path.join(folder, "jobs_*.txt")) if not p.endswith(("_l64.txt", "_l16.txt"))]
        return [("table_l16.txt", "logicals.txt", shared)]
    return [(f"table_l{lanes}.txt", f"logicals_l{lanes}.txt", glob.glob(os.path.join(folder, f"jobs_*_l{lanes}.txt")))
            for lanes in sorted(BUILDS)]


def window_of_table(name, table):
    """The case's window and the window variable of every table index, told apart by the checks it touches."""
    code_name, rounds = next(case[1:3] for case in gen_cases.CASES if case[0] == name)
    window = codes.Window(codes.make_code(code_name), rounds)
    natural = {tuple(np.flatnonzero(column)): v for v, column in enumerate(window.matrix().T)}
    assert len(natural) == window.num_vars
    num_vars, num_checks, _, rows, _ = table
    found = {}
    for index, column in enumerate(table_matrix(rows, num_vars, num_checks).T):
        touched = tuple(np.flatnonzero(column))
        if touched:
            assert touched in natural
            found[index] = natural[touched]
    assert sorted(found.values()) == list(range(window.num_vars))
    return window, found


@pytest.mark.parametrize("name", CASE_NAMES)
def test_numbering_poses_the_window(name):
    folder = os.path.join(CASE_ROOT, name)
    natural_errors = {}
    for table, logicals, job_files in build_files(folder):
        window, found = window_of_table(name, casefiles.read_table(os.path.join(folder, table)))
        _, logical_sets = casefiles.read_logicals(os.path.join(folder, logicals))
        assert sorted(sorted(found[v] for v in cols) for cols in logical_sets) == sorted(window.logicals)
        for path in job_files:
            label = os.path.basename(path)[len("jobs_"):len("jobs_") + 4]
            errors = []
            for _, error, _, _, _ in casefiles.read_jobs(path)["jobs"]:
                assert set(np.flatnonzero(error).tolist()) <= set(found)
                errors.append(sorted(found[v] for v in np.flatnonzero(error).tolist()))
            # every build must pose the same errors in the window's own numbering
            assert natural_errors.setdefault(label, errors) == errors


@pytest.mark.parametrize("name", CASE_NAMES)
def test_jobs_consistent(name):
    folder = os.path.join(CASE_ROOT, name)
    for table, logicals, job_files in build_files(folder):
        num_vars, num_checks, _, rows, _ = casefiles.read_table(os.path.join(folder, table))
        h = table_matrix(rows, num_vars, num_checks)
        _, logical_sets = casefiles.read_logicals(os.path.join(folder, logicals))
        assert len(job_files) == 2
        decoder = minsum.LayeredMinSum(rows, num_vars, num_checks, gen_cases.ALPHA)
        for path in sorted(job_files):
            spec = casefiles.read_jobs(path)
            probability = int(os.path.basename(path)[6:9]) / 1000
            assert spec["priors"] == [gen_cases.hardware_prior(probability)] * num_vars
            syndromes = np.array([job[0] for job in spec["jobs"]], dtype=np.int64)
            errors = np.array([job[1] for job in spec["jobs"]], dtype=np.int64)
            assert np.array_equal((errors @ h.T) % 2, syndromes)
            # a shared job set's reference results were written from the 64-lane order, and the 16-lane order
            # must give them too
            success, sweeps, decision = decoder.decode(syndromes[:40], np.full(num_vars, minsum.llr(probability)),
                                                       spec["max_iter"])
            for k in range(len(success)):
                failure = (not success[k]) or minsum.logical_failure(errors[k] ^ decision[k], logical_sets)
                assert spec["jobs"][k][2:] == (int(success[k]), int(sweeps[k]), int(failure))


def window_decoder(name, rounds):
    window = codes.Window(codes.make_code(name), rounds)
    rows = [[(c, cols)] for c, cols in enumerate(window.checks)]
    return window, minsum.LayeredMinSum(rows, window.num_vars, window.num_checks, 0.75)


def test_zero_syndrome_one_sweep():
    window, decoder = window_decoder("bb72", 2)
    success, sweeps, decision = decoder.decode(np.zeros((1, window.num_checks)), np.full(window.num_vars, 4.6), 20)
    assert success[0] and sweeps[0] == 1 and not decision.any()


@pytest.mark.parametrize("column", [0, 5, 100, 140])
def test_single_data_error(column):
    window, decoder = window_decoder("bb72", 2)
    error = np.zeros(window.num_vars, dtype=np.int64)
    error[window.data_columns[column]] = 1
    syndrome = (decoder.h @ error) % 2
    success, sweeps, decision = decoder.decode(syndrome[None, :], np.full(window.num_vars, 4.6), 20)
    assert success[0] and sweeps[0] <= 3
    assert not minsum.logical_failure(error ^ decision[0], window.logicals)


def test_logical_error_is_detected():
    window = codes.Window(codes.make_code("bb72"), 2)
    residual = np.zeros(window.num_vars, dtype=np.int64)
    lz = window.code.logical_z
    partner = np.asarray(codes.GF2(window.code.hz).null_space(), dtype=np.uint8)
    odd = [x for x in partner if (x.astype(np.int64) @ lz.T % 2).any()]
    assert odd
    residual[window.data_columns[np.flatnonzero(odd[0])]] = 1
    assert not ((window.matrix().astype(np.int64) @ residual) % 2).any()
    assert minsum.logical_failure(residual, window.logicals)
