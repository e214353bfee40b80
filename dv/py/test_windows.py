import os

import numpy as np
import pytest

import codes
import packer
import win_ref
import windows

CODES = ("bb72", "hgp_rep10")
SEED = int(os.environ.get("CHV_SEED", "1"))


@pytest.fixture(scope="module", params=CODES)
def code(request):
    return codes.make_code(request.param)


PACKINGS = {}


def shared_numbering(window, lanes):
    key = (window.code.name, window.rounds)
    if key not in PACKINGS:
        packing, _ = packer.pack(window, SEED)
        packer.order_subrows(packing, window.checks)
        PACKINGS[key] = packing
    return windows.HostNumbering(window, PACKINGS[key], lanes)


def test_css_condition(code):
    assert not np.any((code.hx.astype(np.int64) @ code.hz.T.astype(np.int64)) % 2)
    assert not np.any((code.logical_z.astype(np.int64) @ code.hx.T.astype(np.int64)) % 2)


@pytest.mark.parametrize("rounds", (1, 2, 3))
def test_window_convention(code, rounds):
    window = windows.ManagerWindow(code, rounds)
    h = window.matrix()
    m, n = code.hz.shape
    assert h.shape == (rounds * m, rounds * (n + m) + m)
    for column in range(window.num_vars):
        kind, r, index = window.kind[column], window.round[column], window.index[column]
        want = np.zeros(rounds * m, dtype=np.uint8)
        if kind == windows.KIND_DATA:
            want[r * m + np.flatnonzero(code.hz[:, index])] = 1
        elif kind == windows.KIND_MEAS:
            want[r * m + index] = 1
            if r < rounds - 1:
                want[(r + 1) * m + index] = 1
        else:
            want[index] = 1
        assert np.array_equal(h[:, column], want), f"column {column} kind {kind} round {r} index {index}"
    counts = np.bincount(window.kind, minlength=3)
    assert counts[windows.KIND_DATA] == rounds * n
    assert counts[windows.KIND_MEAS] == rounds * m
    assert counts[windows.KIND_NONE] == m


@pytest.mark.parametrize("lanes", (packer.BIG_LANES, packer.SMALL_LANES))
def test_map_inverts_numbering(code, lanes):
    window = windows.ManagerWindow(code, 2)
    numbering = shared_numbering(window, lanes)
    hw = numbering.hw_index
    assert len(set(hw.tolist())) == window.num_vars
    assert np.array_equal(numbering.column[hw], np.arange(window.num_vars))
    unused = np.setdiff1d(np.arange(numbering.num_vars), hw)
    assert np.all(numbering.column[unused] == -1)
    for v in range(numbering.num_vars):
        kind, r, index = windows.decode_entry(numbering.map[v])
        column = numbering.column[v]
        if column < 0:
            assert kind == windows.KIND_NONE
        else:
            assert kind == window.kind[column]
            if kind != windows.KIND_NONE:
                assert (r, index) == (window.round[column], window.index[column])


@pytest.mark.parametrize("lanes", (packer.BIG_LANES, packer.SMALL_LANES))
def test_bank_rules(code, lanes):
    window = windows.ManagerWindow(code, 2)
    numbering = shared_numbering(window, lanes)
    cpw = packer.BIG_CPW if lanes == packer.BIG_LANES else packer.SMALL_CPW
    seen = []
    for row in numbering.rows():
        slots = [v for _, cols in row for v in cols]
        assert len(row) <= cpw and len(slots) <= lanes
        assert len({v % lanes for v in slots}) == len(slots)
        assert all(v < numbering.num_vars for v in slots)
        seen += [c for c, _ in row]
    assert sorted(seen) == list(range(window.num_checks))


def streams_of(code, count, probability, seed):
    rng = np.random.default_rng(seed)
    return [windows.Stream(code, 12, probability, probability, rng) for _ in range(count)]


def test_stream_rounds(code):
    stream = streams_of(code, 1, 0.05, SEED)[0]
    cumulative = np.zeros(code.n, dtype=np.uint8)
    for t in range(stream.rounds):
        cumulative ^= stream.data[t]
        syndrome = (code.hz.astype(np.int64) @ cumulative) % 2
        assert np.array_equal(stream.raw[t], syndrome.astype(np.uint8) ^ stream.meas[t])
    assert not stream.meas[-1].any()


@pytest.mark.parametrize("rounds,committed", ((2, 1), (3, 1), (3, 2)))
@pytest.mark.parametrize("ref_mode", (0, 1))
def test_perfect_decoder_frame(code, rounds, committed, ref_mode):
    window = windows.ManagerWindow(code, rounds)
    numbering = shared_numbering(window, packer.BIG_LANES)
    streams = streams_of(code, 6, 0.03, SEED + rounds)
    settings = win_ref.Settings(window.m, code.n, rounds, committed, ref_mode, numbering.map)
    frames, records = win_ref.run_streams(np.array([s.raw for s in streams]), settings,
                                          windows.perfect_decoder(numbering, streams, ref_mode))
    assert records[-1].final and records[-1].t0 + records[-1].count == streams[0].rounds
    for k, stream in enumerate(streams):
        assert np.array_equal(frames[k], stream.truth(ref_mode))
        assert not windows.logical_failure(frames[k], stream.truth(ref_mode), code)


@pytest.mark.parametrize("ref_mode", (0, 1))
def test_failed_window_folds(code, ref_mode):
    window = windows.ManagerWindow(code, 3)
    numbering = shared_numbering(window, packer.BIG_LANES)
    streams = streams_of(code, 4, 0.03, SEED + 7)
    perfect = windows.perfect_decoder(numbering, streams, ref_mode)
    failing = (2, 3, 7)

    def decoder(syndromes, context):
        corrected, decisions = perfect(syndromes, context)
        if context["t0"] in failing:
            corrected = np.zeros_like(corrected)
        return corrected, decisions

    settings = win_ref.Settings(window.m, code.n, 3, 1, ref_mode, numbering.map)
    frames, records = win_ref.run_streams(np.array([s.raw for s in streams]), settings, decoder, keep=True)
    for record in records:
        if record.t0 in failing:
            assert not record.updates.any()
    for k, stream in enumerate(streams):
        missed = np.bitwise_xor.reduce(stream.data[list(failing)], axis=0)
        assert np.array_equal(frames[k], stream.truth(ref_mode) ^ missed)


def test_schedule():
    settings = win_ref.Settings(4, 4, 3, 1, 0, [0])
    assert win_ref.schedule(5, settings) == [(0, 1, False), (1, 1, False), (2, 3, True)]
    settings = win_ref.Settings(4, 4, 3, 2, 1, [0])
    assert win_ref.schedule(6, settings) == [(1, 2, False), (3, 3, True)]
    assert win_ref.schedule(1, settings) == []


def test_bad_round_repeats_previous():
    settings = win_ref.Settings(2, 2, 2, 1, 0, [windows.map_entry(windows.KIND_DATA, 0, 0)])
    raw = np.array([[[1, 0], [1, 1], [0, 1]]], dtype=np.uint8)
    bad = np.array([[False, True, False]])
    seen = []

    def decoder(syndromes, context):
        seen.append(syndromes[0].tolist())
        return np.zeros(1, dtype=bool), np.zeros((1, 1), dtype=np.uint8)

    win_ref.run_streams(raw, settings, decoder, bad=bad)
    assert seen[0] == [1, 0, 0, 0]
    assert seen[1] == [0, 0, 0, 1]


def test_minsum_quiet_stream(code):
    window = windows.ManagerWindow(code, 2)
    numbering = shared_numbering(window, packer.BIG_LANES)
    streams = streams_of(code, 2, 0.0, SEED)
    settings = win_ref.Settings(window.m, code.n, 2, 1, 0, numbering.map)
    frames, _ = win_ref.run_streams(np.array([s.raw for s in streams]), settings,
                                    windows.minsum_decoder(numbering, 0.01, 0.01, 20, 0.75))
    assert not frames.any()
