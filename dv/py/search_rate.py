#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

import casefiles
import minsum

RESOLVED_TARGET = 0.5
STATUS_SUCCESS = 0


def outcomes(h, jobs, results, logical_sets):
    solved, logical, corrections = [], [], []
    mismatched = 0
    for k in range(len(results)):
        syndrome, error = jobs[k][0], jobs[k][1]
        status, _, correction = results[k]
        ok = bool(np.array_equal((h @ correction.astype(np.int64)) % 2, syndrome))
        mismatched += (status == STATUS_SUCCESS) != ok
        solved.append(ok)
        logical.append((not ok) or minsum.logical_failure(error ^ correction, logical_sets))
        corrections.append(correction)
    return solved, logical, corrections, mismatched


def main():
    parser = argparse.ArgumentParser(description="Measure how many plain-BP failures the search resolves.")
    parser.add_argument("jobs", help="jobs_<label>.txt of a case")
    parser.add_argument("plain", help="results with the search off, one res line per job")
    parser.add_argument("search", help="results of the same jobs with the search on")
    parser.add_argument("--table", help="table file for H (default: table_l64.txt beside the jobs file)")
    args = parser.parse_args()
    folder = os.path.dirname(os.path.abspath(args.jobs))
    try:
        spec = casefiles.read_jobs(args.jobs)
        table = args.table or os.path.join(folder, "table_l64.txt")
        num_vars, num_checks, _, rows, _ = casefiles.read_table(table)
        _, logical_sets = casefiles.read_logicals(casefiles.logicals_path(folder, table))
        if (num_vars, num_checks) != (spec["num_vars"], spec["num_checks"]):
            raise casefiles.FormatError("table and jobs file disagree on N or M")
        plain = casefiles.read_results(args.plain, num_vars, len(spec["jobs"]), prefix=True)
        search = casefiles.read_results(args.search, num_vars, len(spec["jobs"]), prefix=True)
        if len(plain) != len(search):
            raise casefiles.FormatError(f"{len(plain)} plain results and {len(search)} search results")
    except (OSError, casefiles.FormatError, ValueError, IndexError) as error:
        print(f"ERROR: {error}")
        return 2

    h = np.zeros((num_checks, num_vars), dtype=np.int64)
    for row in rows:
        for check, cols in row:
            h[check, cols] = 1

    jobs = spec["jobs"]
    plain_solved, plain_logical, plain_corr, plain_bad = outcomes(h, jobs, plain, logical_sets)
    search_solved, search_logical, search_corr, search_bad = outcomes(h, jobs, search, logical_sets)
    count = len(plain)
    failures = [k for k in range(count) if not plain_solved[k]]
    resolved = sum(search_solved[k] for k in failures)
    resolved_logical = sum(search_solved[k] and search_logical[k] for k in failures)
    changed = sum(plain_solved[k] and not (search_solved[k] and np.array_equal(plain_corr[k], search_corr[k]))
                  for k in range(count))
    plain_rate = sum(plain_logical) / count
    search_rate = sum(search_logical) / count
    plain_undetected = sum(plain_logical[k] and plain_solved[k] for k in range(count)) / count
    search_undetected = sum(search_logical[k] and search_solved[k] for k in range(count)) / count

    print(f"jobs {count} of {len(jobs)}")
    print(f"plain-BP failures {len(failures)}")
    if failures:
        print(f"resolved {resolved} of {len(failures)}, fraction {resolved / len(failures):.3f}")
    else:
        print("resolved 0 of 0, fraction not defined")
    print(f"resolved with a logical error {resolved_logical}")
    print(f"logical failure without search {plain_rate:.4f} (syndrome met {plain_undetected:.4f})")
    print(f"logical failure with search {search_rate:.4f} (syndrome met {search_undetected:.4f})")
    print(f"plain-BP successes changed by the search {changed}")

    if plain_bad or search_bad:
        print(f"ERROR: {plain_bad} plain and {search_bad} search results whose status disagrees with H e = s")
        return 1
    if changed:
        print(f"ERROR: the search changed {changed} plain-BP successes")
        return 1
    if not failures:
        print("MISS: no plain-BP failure to resolve")
    elif resolved / len(failures) < RESOLVED_TARGET:
        print(f"MISS: resolved fraction {resolved / len(failures):.3f} below {RESOLVED_TARGET}")
    if search_rate > plain_rate:
        print(f"MISS: logical failure rate with search {search_rate:.4f} above {plain_rate:.4f} without")
    return 0


if __name__ == "__main__":
    sys.exit(main())
