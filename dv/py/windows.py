import numpy as np

import codes
import minsum
import packer

KIND_NONE, KIND_DATA, KIND_MEAS = 0, 1, 2


def map_entry(kind, round_index, index):
    return (kind & 3) | (round_index & 0xF) << 8 | (index & 0xFFF) << 16


def decode_entry(entry):
    return entry & 3, (entry >> 8) & 0xF, (entry >> 16) & 0xFFF


class ManagerWindow(codes.Window):
    """Window of W rounds in the manager's convention, decoding X errors with the Z checks.

    Check r m + c is check c of window round r. The natural columns are the
    rounds of codes.Window (data errors, then measurement errors, n + m a
    round) followed by the m measurement errors before the window, which
    touch round 0 alone and explain events that an earlier window left at
    the lower edge.
    """

    def __init__(self, code, rounds):
        super().__init__(code, rounds)
        self.m = code.hz.shape[0]
        self.edge_base = rounds * self.block
        self.num_vars = self.edge_base + self.m
        for c in range(self.m):
            self.checks[c] = sorted(self.checks[c] + [self.edge_base + c])
        self.kind = np.zeros(self.num_vars, dtype=np.int64)
        self.round = np.zeros(self.num_vars, dtype=np.int64)
        self.index = np.zeros(self.num_vars, dtype=np.int64)
        for t in range(rounds):
            base = t * self.block
            self.kind[base:base + code.n] = KIND_DATA
            self.kind[base + code.n:base + self.block] = KIND_MEAS
            self.round[base:base + self.block] = t
            self.index[base:base + code.n] = np.arange(code.n)
            self.index[base + code.n:base + self.block] = np.arange(self.m)
        self.kind[self.edge_base:] = KIND_NONE
        self.index[self.edge_base:] = np.arange(self.m)

    def entry(self, column):
        return map_entry(int(self.kind[column]), int(self.round[column]), int(self.index[column]))


class HostNumbering:
    """The host's renumbering of one build's table and the manager's map, its inverse."""

    def __init__(self, window, packing, lanes):
        self.window = window
        self.packing = packing
        self.lanes = lanes
        self.num_vars = packing.num_vars
        self.hw_index = np.array(packing.hw_index, dtype=np.int64)
        self.column = np.full(self.num_vars, -1, dtype=np.int64)
        self.column[self.hw_index] = np.arange(window.num_vars)
        self.map = [window.entry(int(v)) if v >= 0 else map_entry(KIND_NONE, 0, 0) for v in self.column]

    def rows(self):
        return [[(c, sorted(int(self.hw_index[v]) for v in self.window.checks[c])) for c in row]
                for row in self.packing.rows(self.lanes)]

    def priors(self, data_value, meas_value):
        """One value a hardware variable: data columns, measurement and edge columns, unused indices."""
        values = np.full(self.num_vars, meas_value, dtype=type(meas_value))
        for hw, column in enumerate(self.column):
            if column >= 0 and self.window.kind[column] == KIND_DATA:
                values[hw] = data_value
        return values

    def logical_sets(self):
        """Z logicals of the code on the frame's qubits."""
        return [np.flatnonzero(row).tolist() for row in self.window.code.logical_z]


def numberings(window, seed):
    packings = packer.pack_builds(window, seed)
    return {lanes: HostNumbering(window, packings[lanes], lanes) for lanes in (packer.BIG_LANES, packer.SMALL_LANES)}


class Stream:
    """Phenomenological stream of R rounds of one stabilizer type.

    Round t adds data errors e_t at rate p and reads the checks with
    measurement flips f_t at rate q. The raw round is H_Z (e_0 + ... + e_t)
    plus f_t. The last round is read without flips, so the final frame can
    be judged against the true cumulative data error.
    """

    def __init__(self, code, rounds, p, q, rng):
        self.code = code
        self.rounds = rounds
        n = code.n
        m = code.hz.shape[0]
        self.data = (rng.random((rounds, n)) < p).astype(np.uint8)
        self.meas = (rng.random((rounds, m)) < q).astype(np.uint8)
        self.meas[-1] = 0
        self.cumulative = np.bitwise_xor.accumulate(self.data, axis=0)
        self.raw = ((self.cumulative.astype(np.int64) @ code.hz.T.astype(np.int64)) % 2).astype(np.uint8) ^ self.meas

    def truth(self, ref_mode):
        """Final frame of a perfect decoder: the data errors after the reference round in reference mode."""
        frame = self.cumulative[-1].copy()
        if ref_mode:
            frame ^= self.cumulative[0]
        return frame


def logical_failure(frame, truth, code):
    residual = (frame ^ truth).astype(np.int64)
    if np.any((code.hz.astype(np.int64) @ residual) % 2):
        return True
    return bool(np.any((code.logical_z.astype(np.int64) @ residual) % 2))


def minsum_decoder(numbering, p, q, max_iter, alpha):
    """Batch decoder on the window's table rows: every job gives its last hard decision."""
    decoder = minsum.LayeredMinSum(numbering.rows(), numbering.num_vars, numbering.window.num_checks, alpha)
    llr = numbering.priors(minsum.llr(p), minsum.llr(q))

    def decode(syndromes, context):
        _, _, decision = decoder.decode(syndromes, llr, max_iter)
        return np.ones(len(syndromes), dtype=bool), decision

    return decode


def perfect_decoder(numbering, streams, ref_mode):
    """Batch decoder that returns the true errors of each window, in the host's numbering.

    The edge columns take the difference between the manager's reference and
    the syndrome of the true errors committed so far, which is the reference
    round's flips in reference mode and zero otherwise.
    """
    window = numbering.window
    code = window.code
    n = code.n
    hz = code.hz.astype(np.int64)

    def decode(syndromes, context):
        t0, count, final = context["t0"], context["count"], context["final"]
        decisions = np.zeros((len(syndromes), numbering.num_vars), dtype=np.uint8)
        for k, stream in enumerate(streams):
            natural = np.zeros(window.num_vars, dtype=np.uint8)
            for r in range(window.rounds):
                t = t0 + r
                if t >= stream.rounds:
                    break
                base = r * window.block
                natural[base:base + n] = stream.data[t]
                natural[base + n:base + window.block] = stream.meas[t]
            before = stream.cumulative[t0 - 1] if t0 > 0 else np.zeros(n, dtype=np.uint8)
            natural[window.edge_base:] = context["reference"][k] ^ ((hz @ before) % 2).astype(np.uint8)
            decisions[k, numbering.hw_index] = natural
        return np.ones(len(syndromes), dtype=bool), decisions

    return decode
