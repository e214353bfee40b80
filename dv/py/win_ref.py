import numpy as np

from windows import KIND_DATA, KIND_MEAS, decode_entry


class Settings:
    def __init__(self, m, n, w, c, ref_mode, map_entries):
        self.m = m
        self.n = n
        self.w = w
        self.c = c
        self.ref_mode = bool(ref_mode)
        self.map = list(map_entries)
        self.vars = len(self.map)
        fields = [decode_entry(e) for e in self.map]
        self.kind = np.array([f[0] for f in fields], dtype=np.int64)
        self.round = np.array([f[1] for f in fields], dtype=np.int64)
        self.index = np.array([f[2] for f in fields], dtype=np.int64)


class WindowRecord:
    def __init__(self, number, t0, count, final):
        self.number = number
        self.t0 = t0
        self.count = count
        self.final = final
        self.syndromes = None
        self.corrected = None
        self.updates = None


def schedule(length, settings):
    """(t0, C', final) of every window of a stream of the given length."""
    t0 = 1 if settings.ref_mode else 0
    windows = []
    while t0 < length:
        final = t0 + settings.w >= length
        count = length - t0 if final else settings.c
        windows.append((t0, count, final))
        t0 += count
    return windows


def commit_fields(settings, count, correction):
    """Frame update and boundary correction of one corrected window."""
    update = np.zeros(settings.n, dtype=np.uint8)
    boundary = np.zeros(settings.m, dtype=np.uint8)
    for v in np.flatnonzero(correction[:settings.vars]):
        kind, round_index, index = settings.kind[v], settings.round[v], settings.index[v]
        if kind == KIND_DATA and round_index < count:
            update[index] ^= 1
        elif kind == KIND_MEAS and round_index == count - 1:
            boundary[index] ^= 1
    return update, boundary


def run_streams(raw, settings, decoder, bad=None, keep=False):
    """The manager's stream rules on a batch of streams of equal length.

    raw holds the rounds as [stream, round, check] bits and bad marks bad
    rounds. The window schedule does not depend on the results, because a
    failed window advances t0 like a corrected one, so every stream's k-th
    window is decoded in one batch. decoder(syndromes, context) returns the
    corrected flag and the correction bits of each stream's window. Returns
    the final frames and the window records.
    """
    raw = np.asarray(raw, dtype=np.uint8)
    streams, length, m = raw.shape
    if bad is None:
        bad = np.zeros((streams, length), dtype=bool)
    frame = np.zeros((streams, settings.n), dtype=np.uint8)
    reference = np.zeros((streams, m), dtype=np.uint8)
    if settings.ref_mode:
        reference = np.where(bad[:, :1], 0, raw[:, 0]).astype(np.uint8)
    records = []
    for number, (t0, count, final) in enumerate(schedule(length, settings)):
        syndromes = np.zeros((streams, settings.w * m), dtype=np.uint8)
        boundary = np.zeros((streams, m), dtype=np.uint8)
        prev = reference.copy()
        for r in range(settings.w):
            t = t0 + r
            if t >= length:
                now = prev
            else:
                now = np.where(bad[:, t:t + 1], prev, raw[:, t])
            syndromes[:, r * m:(r + 1) * m] = now ^ prev
            prev = now
            if r == count - 1:
                boundary = now.copy()
        context = {"t0": t0, "count": count, "final": final, "reference": reference.copy()}
        corrected, corrections = decoder(syndromes, context)
        updates = np.zeros((streams, settings.n), dtype=np.uint8)
        for k in range(streams):
            if not corrected[k]:
                continue
            update, fix = commit_fields(settings, count, corrections[k])
            updates[k] = update
            frame[k] ^= update
            reference[k] = boundary[k] ^ fix
        record = WindowRecord(number, t0, count, final)
        if keep:
            record.syndromes = syndromes
            record.corrected = np.asarray(corrected, dtype=bool)
            record.updates = updates
        records.append(record)
    return frame, records
