import galois
import numpy as np

GF2 = galois.GF(2)


def gf2_rank(matrix):
    return int(np.linalg.matrix_rank(GF2(np.asarray(matrix, dtype=np.uint8) & 1)))


def circulant_shift(size, power):
    return np.roll(np.eye(size, dtype=np.uint8), power % size, axis=1)


def bb_code(l, m):
    """Bivariate-bicycle code with A = x^3 + y + y^2 and B = y^3 + x + x^2.

    x = S_l (x) I_m and y = I_l (x) S_m, where S is the cyclic shift.
    """
    x = np.kron(circulant_shift(l, 1), np.eye(m, dtype=np.uint8))
    y = np.kron(np.eye(l, dtype=np.uint8), circulant_shift(m, 1))
    power = np.linalg.matrix_power
    a = (power(x, 3) + y + power(y, 2)) % 2
    b = (power(y, 3) + x + power(x, 2)) % 2
    hx = np.hstack([a, b]).astype(np.uint8)
    hz = np.hstack([b.T, a.T]).astype(np.uint8)
    return hx, hz


def repetition_cyclic(length):
    return ((np.eye(length, dtype=np.uint8) + circulant_shift(length, 1)) % 2).astype(np.uint8)


def hgp_code(h1, h2):
    """Hypergraph product: H_X = [H1 (x) I | I (x) H2^T], H_Z = [I (x) H2 | H1^T (x) I]."""
    m1, n1 = h1.shape
    m2, n2 = h2.shape
    hx = np.hstack([np.kron(h1, np.eye(n2, dtype=np.uint8)), np.kron(np.eye(m1, dtype=np.uint8), h2.T)])
    hz = np.hstack([np.kron(np.eye(n1, dtype=np.uint8), h2), np.kron(h1.T, np.eye(m2, dtype=np.uint8))])
    return (hx % 2).astype(np.uint8), (hz % 2).astype(np.uint8)


def logicals(hx, hz):
    """Z logicals: a basis of ker(H_X) that is independent modulo the row space of H_Z.

    Both come from Gauss-Jordan elimination over GF(2) (galois row_reduce).
    The columns of [H_Z^T | ker(H_X)^T] are reduced left to right, so a pivot
    in the second block marks a kernel vector outside the span of everything
    before it.
    """
    kernel = np.asarray(GF2(hx).null_space(), dtype=np.uint8)
    stacked = GF2(np.hstack([hz.T, kernel.T]))
    reduced = np.asarray(stacked.row_reduce(), dtype=np.uint8)
    pivots = []
    for row in reduced:
        nonzero = np.flatnonzero(row)
        if nonzero.size:
            pivots.append(int(nonzero[0]))
    first = hz.shape[0]
    chosen = [p - first for p in pivots if p >= first]
    return kernel[chosen]


class Code:
    def __init__(self, name, hx, hz, k_expected, group_shape):
        if np.any((hx.astype(np.int64) @ hz.T.astype(np.int64)) % 2):
            raise ValueError(f"{name}: H_X H_Z^T is not zero")
        self.name = name
        self.group_shape = group_shape
        self.hx = hx
        self.hz = hz
        self.n = hx.shape[1]
        self.rank_x = gf2_rank(hx)
        self.rank_z = gf2_rank(hz)
        self.k = self.n - self.rank_x - self.rank_z
        if self.k != k_expected:
            raise ValueError(f"{name}: k = {self.k}, expected {k_expected}")
        self.logical_z = logicals(hx, hz)
        if self.logical_z.shape[0] != self.k:
            raise ValueError(f"{name}: found {self.logical_z.shape[0]} logicals, expected {self.k}")


def make_code(name):
    if name == "bb72":
        return Code(name, *bb_code(6, 6), 12, (6, 6))
    if name == "bb144":
        return Code(name, *bb_code(12, 6), 12, (12, 6))
    if name == "hgp_rep10":
        rep = repetition_cyclic(10)
        return Code(name, *hgp_code(rep, rep), 2, (10, 10))
    raise KeyError(name)


class Window:
    """Phenomenological window of R rounds, decoding X errors with the Z checks.

    H = H_Z has m rows and n columns. Round t owns the natural columns
    t*(n+m) to t*(n+m)+n-1 for data errors e_t (new in round t) and the next m
    columns for measurement errors q_t of the round's m syndrome bits.
    Detector (t, i) has natural check index t*m + i and is the syndrome
    difference of rounds t and t-1, so it touches the data columns of row i of
    H in round t, the measurement column (t, i) and, for t > 0, the
    measurement column (t-1, i). The last round's measurement errors are seen
    by one detector only, since the window is open at its end.

    A residual r = e xor e_hat with Hw r = 0 is a logical failure when the
    xor of its data parts over all rounds has odd overlap with a Z logical.
    The window form of a logical repeats its support in every round.
    """

    def __init__(self, code, rounds):
        self.code = code
        self.rounds = rounds
        n = code.n
        m = code.hz.shape[0]
        self.block = n + m
        self.num_vars = rounds * (n + m)
        self.num_checks = rounds * m
        checks = []
        for t in range(rounds):
            base = t * self.block
            for i in range(m):
                cols = [base + j for j in np.flatnonzero(code.hz[i])]
                cols.append(base + n + i)
                if t > 0:
                    cols.append(base - m + i)
                checks.append(sorted(int(c) for c in cols))
        self.checks = checks
        self.data_columns = np.array([t * self.block + j for t in range(rounds) for j in range(n)])
        self.logicals = [
            sorted(int(t * self.block + j) for t in range(rounds) for j in np.flatnonzero(row))
            for row in code.logical_z
        ]

    def matrix(self):
        h = np.zeros((self.num_checks, self.num_vars), dtype=np.uint8)
        for c, cols in enumerate(self.checks):
            h[c, cols] = 1
        return h
