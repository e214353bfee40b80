#!/usr/bin/env python3
import argparse
import math
import os
import sys

import numpy as np

import casefiles
import minsum

RATIO_TARGET = 1.25
STATUS_SUCCESS = 0


def main():
    parser = argparse.ArgumentParser(description="Compare hardware results with the floating-point reference.")
    parser.add_argument("jobs", help="jobs_<label>.txt of a case")
    parser.add_argument("results", help="hardware results, one res line per job")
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
        results = casefiles.read_results(args.results, num_vars, len(spec["jobs"]))
    except (OSError, casefiles.FormatError, ValueError) as error:
        print(f"ERROR: {error}")
        return 2

    h = np.zeros((num_checks, num_vars), dtype=np.int64)
    for row in rows:
        for check, cols in row:
            h[check, cols] = 1

    jobs = spec["jobs"]
    hw_fail = hw_logical = np_fail = np_logical = mismatched = 0
    for k, (syndrome, error, success, _, failure) in enumerate(jobs):
        status, _, correction = results[k]
        solved = bool(np.array_equal((h @ correction.astype(np.int64)) % 2, syndrome))
        if (status == STATUS_SUCCESS) != solved:
            mismatched += 1
        hw_fail += not solved
        hw_logical += (not solved) or minsum.logical_failure(error ^ correction, logical_sets)
        np_fail += not success
        np_logical += failure

    count = len(jobs)
    hw_rate, np_rate = hw_fail / count, np_fail / count
    ratio = hw_rate / np_rate if np_rate else (math.inf if hw_rate else 1.0)
    print(f"jobs {count}")
    print(f"syndrome failure: hardware {hw_rate:.4f} reference {np_rate:.4f} ratio {ratio:.3f}")
    print(f"logical failure: hardware {hw_logical / count:.4f} reference {np_logical / count:.4f}")
    if mismatched:
        print(f"ERROR: {mismatched} jobs whose status disagrees with H e = s")
        return 1
    # a missed target is reported, not failed, so the caller lists it among the misses
    if ratio > RATIO_TARGET:
        print(f"MISS: syndrome failure ratio {ratio:.3f} above {RATIO_TARGET}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
