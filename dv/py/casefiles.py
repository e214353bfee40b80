import math
import os

import numpy as np

NORM_CODES = {1.0: 0, 0.875: 1, 0.75: 2, 0.625: 3}


class FormatError(Exception):
    pass


def words(bits):
    bits = np.asarray(bits, dtype=np.uint8)
    count = math.ceil(bits.size / 64)
    padded = np.zeros(count * 64, dtype=np.uint64)
    padded[:bits.size] = bits
    weights = np.uint64(1) << np.arange(64, dtype=np.uint64)
    return [int((padded[64 * w:64 * w + 64] * weights).sum()) for w in range(count)]


def unpack_words(hex_words, size):
    bits = np.zeros(len(hex_words) * 64, dtype=np.uint8)
    for w, text in enumerate(hex_words):
        if len(text) != 16:
            raise FormatError(f"hex word {text!r} is not 16 digits")
        try:
            value = int(text, 16)
        except ValueError:
            raise FormatError(f"bad hex word {text!r}") from None
        for b in range(64):
            bits[64 * w + b] = (value >> b) & 1
    if bits[size:].any():
        raise FormatError("bits set at or above the vector length")
    return bits[:size]


def write_table(path, header, num_vars, num_checks, rows, ends, lanes):
    edges = sum(len(cols) for row in rows for _, cols in row)
    lines = [f"# {header}", f"{num_vars} {num_checks} {len(rows)} {edges} {lanes}"]
    for row, end in zip(rows, ends):
        fields = [end, len(row)]
        for check, cols in row:
            fields += [check, len(cols)]
        for _, cols in row:
            fields += cols
        lines.append(" ".join(str(x) for x in fields))
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


def integers(line, path):
    try:
        return [int(x) for x in line.split()]
    except ValueError:
        raise FormatError(f"{path}: not an integer line: {line!r}") from None


def read_table(path):
    with open(path) as source:
        lines = source.read().splitlines()
    if not lines or not lines[0].startswith("#"):
        raise FormatError(f"{path}: missing comment line")
    num_vars, num_checks, num_rows, edges, lanes = integers(lines[1], path)
    if len(lines) != 2 + num_rows:
        raise FormatError(f"{path}: expected {num_rows} rows")
    rows, ends = [], []
    for line in lines[2:]:
        fields = integers(line, path)
        end, count = fields[0], fields[1]
        pairs = fields[2:2 + 2 * count]
        slots = fields[2 + 2 * count:]
        weights = pairs[1::2]
        if len(pairs) != 2 * count or len(slots) != sum(weights):
            raise FormatError(f"{path}: row field count mismatch: {line!r}")
        row, offset = [], 0
        for check, weight in zip(pairs[0::2], weights):
            row.append((check, slots[offset:offset + weight]))
            offset += weight
        rows.append(row)
        ends.append(end)
    if sum(len(cols) for row in rows for _, cols in row) != edges:
        raise FormatError(f"{path}: edge count mismatch")
    return num_vars, num_checks, lanes, rows, ends


def write_logicals(path, header, num_vars, logical_sets):
    lines = [f"# {header}", f"{len(logical_sets)} {num_vars}"]
    for cols in logical_sets:
        lines.append(" ".join(str(x) for x in [len(cols)] + list(cols)))
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


def logicals_path(folder, table_path):
    """The logicals of the table's own build where the case numbers each build apart, else the shared ones."""
    stem = os.path.splitext(os.path.basename(table_path))[0]
    own = os.path.join(folder, "logicals" + stem[len("table"):] + ".txt")
    return own if os.path.exists(own) else os.path.join(folder, "logicals.txt")


def read_logicals(path):
    with open(path) as source:
        lines = source.read().splitlines()
    count, num_vars = integers(lines[1], path)
    sets = []
    for line in lines[2:]:
        fields = integers(line, path)
        if fields[0] != len(fields) - 1:
            raise FormatError(f"{path}: bad logical line")
        sets.append(fields[1:])
    if len(sets) != count:
        raise FormatError(f"{path}: expected {count} logicals")
    return num_vars, sets


def write_jobs(path, header, num_vars, num_checks, max_iter, norm, priors, jobs):
    lines = [f"# {header}", f"{num_vars} {num_checks} {len(jobs)} {max_iter} {norm}",
             "priors " + " ".join(str(int(x)) for x in priors)]
    for k, (syndrome, error, success, sweeps, failure) in enumerate(jobs):
        s_words = words(syndrome)
        e_words = words(error)
        lines.append(
            f"job {k} s {len(s_words)} " + " ".join(f"{w:016x}" for w in s_words)
            + f" e {len(e_words)} " + " ".join(f"{w:016x}" for w in e_words)
            + f" np {int(success)} {int(sweeps)} {int(failure)}")
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


def read_jobs(path):
    with open(path) as source:
        lines = source.read().splitlines()
    if len(lines) < 3 or not lines[0].startswith("#"):
        raise FormatError(f"{path}: too short or no comment line")
    num_vars, num_checks, count, max_iter, norm = integers(lines[1], path)
    prior_fields = lines[2].split()
    if prior_fields[0] != "priors" or len(prior_fields) != num_vars + 1:
        raise FormatError(f"{path}: bad priors line")
    priors = integers(" ".join(prior_fields[1:]), path)
    jobs = []
    syndrome_words = math.ceil(num_checks / 64)
    error_words = math.ceil(num_vars / 64)
    for k, line in enumerate(lines[3:]):
        fields = line.split()
        expected = 6 + syndrome_words + error_words + 4
        if (len(fields) != expected or fields[0] != "job" or fields[1] != str(k) or fields[2] != "s"
                or fields[3] != str(syndrome_words) or fields[4 + syndrome_words] != "e"
                or fields[5 + syndrome_words] != str(error_words) or fields[-4] != "np"):
            raise FormatError(f"{path}: bad job line {k}")
        syndrome = unpack_words(fields[4:4 + syndrome_words], num_checks)
        error = unpack_words(fields[6 + syndrome_words:6 + syndrome_words + error_words], num_vars)
        success, sweeps, failure = integers(" ".join(fields[-3:]), path)
        jobs.append((syndrome, error, success, sweeps, failure))
    if len(jobs) != count:
        raise FormatError(f"{path}: expected {count} jobs, found {len(jobs)}")
    return {"num_vars": num_vars, "num_checks": num_checks, "max_iter": max_iter,
            "norm": norm, "priors": priors, "jobs": jobs}


def read_results(path, num_vars, count, prefix=False):
    """Hardware results, one `res <k> <status> <sweeps> <words>` line per job.

    With prefix set, the lines may cover only jobs 0 to n-1 of a shorter run.
    """
    words = math.ceil(num_vars / 64)
    results = {}
    with open(path) as source:
        for number, line in enumerate(source, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] != "res" or len(fields) != 4 + words:
                raise FormatError(f"{path}:{number}: expected res <k> <status> <sweeps> and {words} words")
            try:
                k, status, sweeps = int(fields[1]), int(fields[2]), int(fields[3])
            except ValueError:
                raise FormatError(f"{path}:{number}: bad integer field") from None
            if not 0 <= k < count or k in results:
                raise FormatError(f"{path}:{number}: job {k} out of range or repeated")
            results[k] = (status, sweeps, unpack_words(fields[4:], num_vars))
    if prefix:
        if not results or sorted(results) != list(range(len(results))):
            raise FormatError(f"{path}: results do not cover jobs 0 to n-1")
    elif len(results) != count:
        raise FormatError(f"{path}: {len(results)} results for {count} jobs")
    return results
