#!/usr/bin/env python3
import argparse
import math
import os
import sys

import numpy as np

import casefiles
import codes
import gen_cases
import minsum
import osd_ref

COMMAND = "python3 dv/py/osd_cases.py"
HERE = os.path.dirname(os.path.abspath(__file__))
CASE_ROOT = os.path.normpath(os.path.join(HERE, "..", "tests", "cases"))

SOFT_SCALE = 4.0
FAILURES_PER_RATE = 40
BATCH = 500
MAX_BATCHES = 40
BP_RUNS = [(127, 64, 0), (127, 64, 8), (127, 64, 16), (127, 128, 16)]
FIGURE_LIMIT = 64
FIGURE_ORDERS = (0, 8, 16)

# case, code, rounds, error rates, seed
BP_CASES = [
    ("bb72_r2", "bb72", 2, (0.010, 0.020), 57202),
    ("bb72_r3", "bb72", 3, (0.010, 0.020), 57203),
    ("bb144_r2", "bb144", 2, (0.008, 0.015), 514402),
    ("hgp_rep10_r2", "hgp_rep10", 2, (0.003, 0.005), 520002),
]
RANDOM_CASES = ["rand_mixed", "rand_deficient", "rand_heavy", "rand_limits"]

SOURCE_RANDOM = 0
SOURCE_BP = 1


# floating-point min-sum posteriors

def minsum_posteriors(decoder, syndromes, llr, max_iter):
    """The sweeps of minsum.LayeredMinSum.decode, keeping the posteriors of the stopping sweep."""
    syndromes = np.asarray(syndromes, dtype=np.int64)
    jobs = syndromes.shape[0]
    posterior = np.tile(np.asarray(llr, dtype=np.float64), (jobs, 1))
    messages = [np.zeros((jobs,) + mask.shape) for _, _, mask in decoder.layout]
    success = np.zeros(jobs, dtype=bool)
    final = posterior.copy()

    for _ in range(max_iter):
        for (checks, index, mask), stored in zip(decoder.layout, messages):
            q = posterior[:, index] - stored
            magnitude = np.where(mask, np.abs(q), np.inf)
            negative = (q < 0) & mask
            first = np.argmin(magnitude, axis=2)
            min1 = np.take_along_axis(magnitude, first[..., None], axis=2)
            np.put_along_axis(magnitude, first[..., None], np.inf, axis=2)
            min2 = magnitude.min(axis=2, keepdims=True)
            is_first = np.arange(mask.shape[1]) == first[..., None]
            parity = (syndromes[:, checks] + negative.sum(axis=2)) % 2
            sign = parity[..., None].astype(bool) ^ negative
            size = decoder.alpha * np.where(is_first, min2, min1)
            update = np.where(mask, np.where(sign, -size, size), 0.0)
            stored[...] = update
            posterior[:, index[mask]] = (q + update)[:, mask]

        hard = (posterior < 0).astype(np.int64)
        satisfied = np.all((hard @ decoder.h.T) % 2 == syndromes, axis=1)
        newly = satisfied & ~success
        final[newly] = posterior[newly]
        success |= satisfied
        if success.all():
            break
    final[~success] = posterior[~success]
    return success, final


def quantize(posterior):
    return np.clip(np.rint(posterior * SOFT_SCALE), -127, 127).astype(np.int64)


def hardware_index(window, rows, num_vars):
    """Decoder variable of every window variable, matched by the checks its column touches."""
    support = {}
    for row in rows:
        for check, cols in row:
            for v in cols:
                support.setdefault(v, []).append(check)
    by_checks = {}
    for v, checks in support.items():
        key = tuple(sorted(checks))
        if key in by_checks:
            raise ValueError(f"decoder variables {by_checks[key]} and {v} have the same column")
        by_checks[key] = v
    h = window.matrix()
    index = [by_checks[tuple(np.flatnonzero(h[:, v]).tolist())] for v in range(window.num_vars)]
    if len(set(index)) != len(index) or max(index) >= num_vars:
        raise ValueError("window and decoder table do not match")
    return np.array(index)


# expected results

def expected(table, syndrome, soft, settings):
    results = {}
    for build in ("large", "small"):
        limits = osd_ref.BUILDS[build]
        error, _ = osd_ref.commit_check(table, limits)
        if error:
            results[build] = osd_ref.Result(status=osd_ref.REJECTED, error=error, bound=osd_ref.BOUND_REJECTED)
        else:
            results[build] = osd_ref.run_job(table, syndrome, soft, settings, build)
    return results


# file format

def hex_words(values):
    return " ".join(f"{w:016x}" for w in values)


def result_fields(result, num_vars):
    correction = result.correction if result.correction_follows else np.zeros(num_vars, dtype=np.uint8)
    fields = [result.status, result.error, result.candidate, result.cost, result.columns_used, result.rank,
              result.rows_used, result.list_length, result.candidates, result.eligible, result.order_used,
              result.bound]
    return " ".join(str(int(x)) for x in fields) + " e " + hex_words(osd_ref.pack_bits(correction))


def write_case(path, note, table, stats, jobs, logical_sets=(), figures=()):
    """jobs: (source, syndrome words, soft words, true error, [(settings, results by build)]).

    figures: (limit, order, {build: (resolved, logical, failed)}) from the reference's own results.
    """
    n, m = table.num_vars, table.num_checks
    commits = [osd_ref.commit_check(table, osd_ref.BUILDS[b]) for b in ("large", "small")]
    lines = [f"# generated by {COMMAND} ({note})",
             f"osd {n} {m} {table.edges} {len(jobs)}",
             "shots {} {} {}".format(*stats),
             "commit {} {} {} {}".format(*commits[0], *commits[1]),
             "ptr " + " ".join(str(p) for p in table.pointers),
             "chk " + " ".join(str(c) for c in table.checks)]
    for k, (source, syndrome_words, soft_words, error, runs) in enumerate(jobs):
        lines.append(f"job {k} {source} s {hex_words(syndrome_words)} v {hex_words(soft_words)} "
                     f"t {hex_words(osd_ref.pack_bits(error))} runs {len(runs)}")
        for settings, results in runs:
            lines.append(f"run {settings.threshold} {settings.column_limit} {settings.order} "
                         f"large {result_fields(results['large'], n)} small {result_fields(results['small'], n)}")

    # window logicals and reference figures after the jobs
    if logical_sets:
        lines.append(f"logical {len(logical_sets)}")
        for cols in logical_sets:
            mask = np.zeros(n, dtype=np.uint8)
            mask[list(cols)] = 1
            lines.append("l " + hex_words(osd_ref.pack_bits(mask)))
    for limit, order, counts in figures:
        lines.append(f"figure {limit} {order} " +
                     " ".join(f"{b} {' '.join(str(c) for c in counts[b])}" for b in ("large", "small")))
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


def read_case(path):
    with open(path) as source:
        lines = source.read().splitlines()
    if not lines[0].startswith("# generated by"):
        raise casefiles.FormatError(f"{path}: no generator line")
    head = lines[1].split()
    n, m, e, count = (int(x) for x in head[1:5])
    shots = [int(x) for x in lines[2].split()[1:]]
    commit = [int(x) for x in lines[3].split()[1:]]
    pointers = [int(x) for x in lines[4].split()[1:]]
    checks = [int(x) for x in lines[5].split()[1:]]
    table = osd_ref.Table(n, m, pointers, checks)
    if table.edges != e:
        raise casefiles.FormatError(f"{path}: {table.edges} edges, header says {e}")
    syndrome_words, soft_words, vector_words = math.ceil(m / 64), math.ceil(n / 8), math.ceil(n / 64)
    jobs = []
    logical_sets, figures = [], []
    position = 6
    while position < len(lines):
        fields = lines[position].split()
        if fields[0] in ("logical", "l", "figure"):
            if fields[0] == "l":
                mask = casefiles.unpack_words(fields[1:1 + vector_words], n)
                logical_sets.append(np.flatnonzero(mask).tolist())
            elif fields[0] == "figure":
                figures.append((int(fields[1]), int(fields[2]),
                                {fields[3]: tuple(int(x) for x in fields[4:7]),
                                 fields[7]: tuple(int(x) for x in fields[8:11])}))
            position += 1
            continue
        if fields[0] != "job" or int(fields[1]) != len(jobs):
            raise casefiles.FormatError(f"{path}: bad job line {position + 1}")
        at = 3
        syndrome = [int(w, 16) for w in fields[at + 1:at + 1 + syndrome_words]]
        at += 1 + syndrome_words
        soft = [int(w, 16) for w in fields[at + 1:at + 1 + soft_words]]
        at += 1 + soft_words
        error = casefiles.unpack_words(fields[at + 1:at + 1 + vector_words], n)
        at += 1 + vector_words
        if fields[at] != "runs" or len(fields) != at + 2:
            raise casefiles.FormatError(f"{path}: bad job line {position + 1}")
        runs = []
        for line in lines[position + 1:position + 1 + int(fields[at + 1])]:
            run = line.split()
            settings = osd_ref.Settings(int(run[1]), int(run[2]), int(run[3]))
            results = {}
            for build, start in (("large", 4), ("small", 4 + 14 + vector_words)):
                if run[start] != build or run[start + 13] != "e":
                    raise casefiles.FormatError(f"{path}: bad run line after job {len(jobs)}")
                values = [int(x) for x in run[start + 1:start + 13]]
                correction = casefiles.unpack_words(run[start + 14:start + 14 + vector_words], n)
                results[build] = values + [correction]
            runs.append((settings, results))
        position += 1 + len(runs)
        jobs.append(dict(source=int(fields[2]), syndrome_words=syndrome, soft_words=soft, error=error, runs=runs,
                         syndrome=unpack_syndrome(syndrome, m), soft=unpack_soft(soft, n),
                         padded_syndrome=unpack_syndrome(syndrome, 64 * syndrome_words),
                         padded_soft=unpack_soft(soft, 8 * soft_words)))
    if len(jobs) != count:
        raise casefiles.FormatError(f"{path}: {len(jobs)} jobs, header says {count}")
    return dict(table=table, shots=shots, commit=commit, jobs=jobs, logicals=logical_sets, figures=figures)


def unpack_syndrome(words, size):
    return np.array([(words[c // 64] >> (c % 64)) & 1 for c in range(size)], dtype=np.uint8)


def unpack_soft(words, size):
    raw = [(words[j // 8] >> (8 * (j % 8))) & 0xFF for j in range(size)]
    return np.array([v - 256 if v > 127 else v for v in raw], dtype=np.int64)


def padded_job(rng, table, syndrome, soft):
    """Syndrome and soft words with random content in the pad bits and pad bytes."""
    n, m = table.num_vars, table.num_checks
    syndrome_bits = np.zeros(64 * math.ceil(m / 64), dtype=np.uint8)
    syndrome_bits[:m] = syndrome
    syndrome_bits[m:] = rng.integers(0, 2, syndrome_bits.size - m)
    soft_bytes = np.zeros(8 * math.ceil(n / 8), dtype=np.int64)
    soft_bytes[:n] = soft
    soft_bytes[n:] = rng.integers(-128, 128, soft_bytes.size - n)
    return osd_ref.pack_bits(syndrome_bits), osd_ref.pack_soft(soft_bytes)


def make_job(rng, table, source, syndrome, soft, error, settings_list):
    syndrome_words, soft_words = padded_job(rng, table, syndrome, soft)
    runs = [(settings, expected(table, syndrome, soft, settings)) for settings in settings_list]
    return (source, syndrome_words, soft_words, np.asarray(error, dtype=np.uint8), runs)


# plain-BP failures

def outcome(h, logical_sets, syndrome, error, status, correction):
    """0 when resolved, 1 for a logical error, 2 for a failure of the post-processor."""
    if status != osd_ref.SUCCESS:
        return 2
    correction = np.asarray(correction, dtype=np.int64)
    if not np.array_equal((h.astype(np.int64) @ correction) % 2, np.asarray(syndrome, dtype=np.int64)):
        return 1
    return int(minsum.logical_failure(np.asarray(error, dtype=np.int64) ^ correction, logical_sets))


def figure_counts(h, logical_sets, jobs, limit=FIGURE_LIMIT, orders=FIGURE_ORDERS):
    """Resolved, logical and failed counts per order; jobs: (syndrome, true error, [(settings, results)])."""
    figures = []
    for order in orders:
        counts = {}
        for build in ("large", "small"):
            tally = [0, 0, 0]
            for syndrome, error, runs in jobs:
                chosen = [results[build] for settings, results in runs
                          if settings.column_limit == limit and settings.order == order]
                if len(chosen) != 1:
                    raise ValueError(f"{len(chosen)} runs at C {limit} and lambda {order}")
                status, correction = chosen[0]
                tally[outcome(h, logical_sets, syndrome, error, status, correction)] += 1
            counts[build] = tuple(tally)
        figures.append((limit, order, counts))
    return figures


def bp_case(name, code_name, rounds, rates, seed, out_root):
    window = codes.Window(codes.make_code(code_name), rounds)
    num_vars, num_checks, _, rows, _ = casefiles.read_table(os.path.join(CASE_ROOT, name, "table_l64.txt"))
    decoder = minsum.LayeredMinSum(rows, num_vars, num_checks, gen_cases.ALPHA)
    hw = hardware_index(window, rows, num_vars)
    h = window.matrix()
    table = osd_ref.Table.from_matrix(h)
    settings_list = [osd_ref.Settings(*run) for run in BP_RUNS]
    written = []

    for rate_number, probability in enumerate(rates):
        rng = np.random.default_rng([seed, rate_number])
        llr = np.full(num_vars, minsum.llr(probability))
        shots = bp_failures = bp_logical = 0
        jobs, outcomes = [], []
        for _ in range(MAX_BATCHES):
            errors = (rng.random((BATCH, window.num_vars)) < probability).astype(np.int64)
            syndromes = (errors @ h.T.astype(np.int64)) % 2
            success, posterior = minsum_posteriors(decoder, syndromes, llr, gen_cases.MAX_ITER)
            posterior = posterior[:, hw]
            shots += BATCH
            for k in range(BATCH):
                if success[k]:
                    residual = errors[k] ^ (posterior[k] < 0)
                    bp_logical += minsum.logical_failure(residual, window.logicals)
                    continue
                bp_failures += 1
                job = make_job(rng, table, SOURCE_BP, syndromes[k], quantize(posterior[k]), errors[k],
                               settings_list)
                jobs.append(job)
                runs = [(settings, {b: (r.status, r.correction if r.correction_follows else np.zeros(window.num_vars))
                                    for b, r in results.items()}) for settings, results in job[4]]
                outcomes.append((syndromes[k], errors[k], runs))
            if bp_failures >= FAILURES_PER_RATE:
                break
        path = os.path.join(out_root, f"osd_{name}_{gen_cases.rate_label(probability)}.txt")
        note = (f"{name} p = q = {probability:.3f}, plain-BP failures of {shots} shots, soft = "
                f"clip(round({SOFT_SCALE:g} x posterior), -127, 127), seed {seed} {rate_number}")
        write_case(path, note, table, (shots, bp_failures, bp_logical), jobs, window.logicals,
                   figure_counts(h, window.logicals, outcomes))
        written.append((path, len(jobs)))
    return written


# random jobs

def random_settings(rng, c_max=128):
    draw = rng.random()
    if draw < 0.06:
        return osd_ref.Settings(int(rng.integers(0, 128)), int(rng.choice([0, 129, 255])), 0)
    if draw < 0.1:
        return osd_ref.Settings(127, int(rng.integers(1, 65)), int(rng.integers(17, 32)))
    if draw < 0.2:
        limit = int(rng.integers(65, c_max + 1))
    elif draw < 0.35:
        limit = int(rng.integers(1, 32))
    else:
        limit = int(rng.integers(32, 65))
    threshold = 127 if rng.random() < 0.6 else int(rng.integers(0, 128))
    return osd_ref.Settings(threshold, limit, int(rng.integers(0, 17)))


def soft_pattern(rng, kind, num_vars):
    if kind == "uniform":
        return rng.integers(-128, 128, num_vars)
    if kind == "equal":
        magnitude = int(rng.integers(0, 128))
        return np.where(rng.random(num_vars) < 0.5, -magnitude, magnitude)
    if kind == "erasure":
        soft = np.where(rng.random(num_vars) < 0.5, -100, 100)
        soft[rng.random(num_vars) < 0.15] = 0
        return soft
    if kind == "minus128":
        soft = rng.integers(-128, 128, num_vars)
        soft[rng.random(num_vars) < 0.3] = -128
        soft[rng.random(num_vars) < 0.1] = 127
        return soft
    if kind == "all_ones":
        return -rng.integers(1, 129, num_vars)
    raise KeyError(kind)


def syndrome_pattern(rng, kind, h, soft, rate=0.05, least=24):
    num_checks, num_vars = h.shape
    hard = (soft < 0).astype(np.int64)
    error = np.zeros(num_vars, dtype=np.int64)
    if kind == "zero":
        return np.zeros(num_checks, dtype=np.int64), error
    if kind == "random":
        return rng.integers(0, 2, num_checks), error
    if kind == "least":
        magnitude = np.minimum(np.abs(soft), 127)
        order = np.lexsort((np.arange(num_vars), magnitude))[:least]
        error = hard.copy()
        error[order] ^= rng.integers(0, 2, order.size)
    elif kind == "near_hard":
        error = hard ^ (rng.random(num_vars) < rate)
    else:
        error = (rng.random(num_vars) < rate).astype(np.int64)
    return (h.astype(np.int64) @ error) % 2, error


def random_matrix(rng, num_checks, weights):
    h = np.zeros((num_checks, len(weights)), dtype=np.uint8)
    for j, weight in enumerate(weights):
        h[rng.choice(num_checks, size=weight, replace=False), j] = 1
    return h


def mixed_jobs(rng, table, h, count, c_max=128, soft_kinds=None, syndrome_kinds=None):
    soft_kinds = soft_kinds or ["uniform", "equal", "erasure", "minus128", "all_ones"]
    syndrome_kinds = syndrome_kinds or ["least", "least", "least", "near_hard", "error", "random", "zero"]
    jobs = []
    for _ in range(count):
        soft = soft_pattern(rng, str(rng.choice(soft_kinds)), table.num_vars)
        syndrome, error = syndrome_pattern(rng, str(rng.choice(syndrome_kinds)), h, soft)
        settings = [random_settings(rng, c_max) for _ in range(int(rng.integers(1, 3)))]
        jobs.append(make_job(rng, table, SOURCE_RANDOM, syndrome, soft, error, settings))
    return jobs


def rand_mixed(rng):
    weights = rng.choice([0, 1, 2, 3, 4, 5, 6, 16], size=203, p=[0.04, 0.1, 0.2, 0.3, 0.15, 0.1, 0.06, 0.05])
    h = random_matrix(rng, 77, weights)
    table = osd_ref.Table.from_matrix(h, offset=3, filler=0xFFFF)
    note = "random H, N 203, M 77, weights 0 to 16, first pointer 3 over unused edges of index 0xFFFF"
    return note, table, mixed_jobs(rng, table, h, 160)


def rand_deficient(rng):
    # the bare Z checks of bb72 have rank 30 of 36, so random syndromes are often outside the span
    h = codes.make_code("bb72").hz
    table = osd_ref.Table.from_matrix(h)
    jobs = []
    for _ in range(60):
        soft = soft_pattern(rng, str(rng.choice(["uniform", "equal", "erasure", "minus128"])), table.num_vars)
        syndrome = rng.integers(0, 2, h.shape[0])
        jobs.append(make_job(rng, table, SOURCE_RANDOM, syndrome, soft, np.zeros(table.num_vars),
                             [osd_ref.Settings(127, 72 if rng.random() < 0.2 else 64, 16)]))
        soft = soft_pattern(rng, "uniform", table.num_vars)
        syndrome, error = syndrome_pattern(rng, "least", h, soft, least=12)
        jobs.append(make_job(rng, table, SOURCE_RANDOM, syndrome, soft, error,
                             [osd_ref.Settings(127, int(rng.integers(8, 40)), int(rng.integers(0, 17)))]))
    note = "H_Z of bb72 alone, rank-deficient rows, an unsolvable or uncovered job then a smaller solvable one"
    return note, table, jobs


def rand_heavy(rng):
    # the least reliable columns are the heavy ones, so the R_MAX prefix ends the build in both builds
    num_vars, num_checks = 1001, 500
    weights = np.where(np.arange(num_vars) < 200, 16, rng.choice([0, 1, 2], size=num_vars, p=[0.2, 0.4, 0.4]))
    weights[200:][np.cumsum(weights[200:]) + 3201 > 4096] = 0
    h = random_matrix(rng, num_checks, weights)
    for j in range(8):
        h[:, j] = 0
        h[16 * j:16 * j + 16, j] = 1
    table = osd_ref.Table.from_matrix(h, offset=1, filler=7)
    jobs = []
    for number in range(40):
        soft = np.where(rng.random(num_vars) < 0.5, -120, 120)
        soft[:200] = rng.integers(-20, 21, 200)
        if number % 4 == 0:
            soft[:8] = np.where(rng.random(8) < 0.5, -1, 1)
            soft[8:200] = np.where(soft[8:200] < 0, -30, 30)
        syndrome, error = syndrome_pattern(rng, "least" if number % 3 else "random", h, soft, least=6)
        settings = [osd_ref.Settings(127, 64, int(rng.integers(0, 17))),
                    osd_ref.Settings(int(rng.integers(20, 128)), 128, 16)]
        jobs.append(make_job(rng, table, SOURCE_RANDOM, syndrome, soft, error, settings))
    note = "random H, N 1001, M 500, E at most 4096, 200 weight-16 columns, the first 8 on disjoint checks"
    return note, table, jobs


def rand_limits(rng):
    # 128 weight-16 columns from edge 1 on checks 0 to 111, then weight 3 and 4 up to E = 16384
    num_vars, num_checks = 4096, 2048
    columns = [sorted(rng.choice(112, size=16, replace=False).tolist()) for _ in range(128)]
    light = [4] * 2431 + [3] * 1537
    columns += [sorted(rng.choice(num_checks, size=w, replace=False).tolist()) for w in light]
    table = osd_ref.Table.from_columns(num_vars, num_checks, columns, offset=1, filler=0xFFFF)
    h = table.matrix()
    jobs = []
    for number in range(12):
        soft = -rng.integers(100, 128, num_vars)
        soft[:128] = -rng.integers(0, 10, 128)
        flips = np.zeros(num_vars, dtype=np.int64)
        flips[:128] = rng.integers(0, 2, 128)
        hard = (soft < 0).astype(np.int64)
        syndrome = (h.astype(np.int64) @ (hard ^ flips)) % 2
        if number % 4 == 3:
            syndrome = rng.integers(0, 2, num_checks)
        jobs.append(make_job(rng, table, SOURCE_RANDOM, syndrome, soft, hard ^ flips,
                             [osd_ref.Settings(127, 128, 16), osd_ref.Settings(127, 64, 16)]))
    note = "large-build limits N 4096, M 2048, E 16384, every h = 1, 128 weight-16 columns at 1 mod 4 on 112 checks"
    return note, table, jobs


RANDOM_BUILDERS = {"rand_mixed": rand_mixed, "rand_deficient": rand_deficient, "rand_heavy": rand_heavy,
                   "rand_limits": rand_limits}


def random_case(name, seed, out_root):
    rng = np.random.default_rng(seed)
    note, table, jobs = RANDOM_BUILDERS[name](rng)
    path = os.path.join(out_root, f"osd_{name}.txt")
    write_case(path, f"{note}, seed {seed}", table, (0, 0, 0), jobs)
    return [(path, len(jobs))]


def main():
    parser = argparse.ArgumentParser(description="Regenerate the post-processor test cases.")
    parser.add_argument("--out", default=CASE_ROOT)
    parser.add_argument("--case", action="append", help="only this case (repeatable)")
    args = parser.parse_args()
    written = []
    for name, code_name, rounds, rates, seed in BP_CASES:
        if not args.case or name in args.case:
            written += bp_case(name, code_name, rounds, rates, seed, args.out)
    for number, name in enumerate(RANDOM_CASES):
        if not args.case or name in args.case:
            written += random_case(name, 9100 + number, args.out)
    for path, count in written:
        print(f"{os.path.relpath(path)}: {count} jobs, {os.path.getsize(path)} bytes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
