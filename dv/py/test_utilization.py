import os

import pytest

import casefiles

CASE_ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
CASE_NAMES = sorted(os.listdir(CASE_ROOT))
BUILDS = (16, 64)


@pytest.mark.parametrize("name", [n for n in CASE_NAMES if n.startswith("bb")])
@pytest.mark.parametrize("lanes", sorted(BUILDS))
def test_bb_utilization_per_iteration(name, lanes):
    _, _, _, rows, _ = casefiles.read_table(os.path.join(CASE_ROOT, name, f"table_l{lanes}.txt"))
    edges = sum(len(cols) for row in rows for _, cols in row)
    variables = [{v for _, cols in row for v in cols} for row in rows]
    # a row sharing a variable with the row before it stalls one cycle, and the wrap into the next sweep counts
    stalls = sum(bool(variables[r] & variables[r - 1]) for r in range(len(rows)))
    assert edges / (lanes * (len(rows) + stalls + 1)) >= 0.75


