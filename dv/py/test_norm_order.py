import itertools

import pytest

MAG_MAX = 31


# shift-add forms of the normalization table
def norm(code, m):
    if code == 0:
        return m
    if code == 1:
        return m - (m >> 3)
    if code == 2:
        return m - (m >> 2)
    return (m >> 1) + (m >> 3)


# min1, pos and min2 of step 3, with a given min2 for a single magnitude
def two_minima(mags, alone):
    min1 = min(mags)
    pos = mags.index(min1)
    rest = [m for j, m in enumerate(mags) if j != pos]
    return min1, pos, min(rest) if rest else alone


@pytest.mark.parametrize("code", range(4))
def test_norm_never_decreases(code):
    for m in range(MAG_MAX):
        assert norm(code, m) <= norm(code, m + 1)


# The check-node unit selects on raw magnitudes and normalizes the selected lanes, while the
# specification normalizes min1 and min2 after the selection. Every ordered triple covers the
# ties and the order cases of a longer check.
@pytest.mark.parametrize("code", range(4))
def test_norm_commutes_with_selection(code):
    for length in (1, 2, 3):
        for mags in itertools.product(range(MAG_MAX + 1), repeat=length):
            min1, pos, min2 = two_minima(list(mags), MAG_MAX)
            normed = [norm(code, m) for m in mags]
            min1n, _, min2n = two_minima(normed, norm(code, MAG_MAX))
            assert (min1n, min2n) == (norm(code, min1), norm(code, min2))
            assert normed[pos] == min1n
            assert min1n <= min2n
