#!/usr/bin/env python3
import argparse
import glob
import os
import sys

import numpy as np

import casefiles
import codes
import osd_cases


def window_of(path):
    stem = os.path.basename(path)[len("osd_"):-len(".txt")]
    for name, code_name, rounds, _, _ in osd_cases.BP_CASES:
        if stem.startswith(name + "_p"):
            return name, stem[len(name) + 1:], codes.Window(codes.make_code(code_name), rounds)
    return None, None, None


def figures(path):
    name, label, window = window_of(path)
    case = osd_cases.read_case(path)
    h = case["table"].matrix()
    if not np.array_equal(h, window.matrix()):
        raise ValueError(f"{path}: table is not the {name} window")
    if sorted(map(sorted, case["logicals"])) != sorted(map(sorted, window.logicals)):
        raise ValueError(f"{path}: logicals are not those of the {name} window")
    shots, bp_failures, bp_logical = case["shots"]
    if bp_failures != len(case["jobs"]):
        raise ValueError(f"{path}: {len(case['jobs'])} jobs for {bp_failures} plain-BP failures")

    # counts from the reference's results in the file
    jobs = [(job["syndrome"], job["error"],
             [(settings, {b: (values[0], values[-1]) for b, values in results.items()})
              for settings, results in job["runs"]]) for job in case["jobs"]]
    computed = osd_cases.figure_counts(h, window.logicals, jobs)
    if computed != case["figures"]:
        raise ValueError(f"{path}: figure lines {case['figures']}, computed {computed}")

    rows = []
    for limit, order, counts in computed:
        for build in ("large", "small"):
            outcomes = [values for job in case["jobs"] for settings, results in job["runs"]
                        if settings.column_limit == limit and settings.order == order
                        for b, values in results.items() if b == build]
            statuses = [values[0] for values in outcomes]
            fixed, logical, failed = counts[build]
            rows.append(dict(case=name, rate=label, build=build, limit=limit, order=order, failures=bp_failures,
                             fixed=fixed, logical=logical, failed=failed,
                             cut=sum(values[4] < values[7] for values in outcomes),
                             uncovered=statuses.count(1), unsolvable=statuses.count(2),
                             bp=(bp_failures + bp_logical) / shots,
                             osd=(bp_logical + logical + failed) / shots, shots=shots))
    return rows


def main():
    parser = argparse.ArgumentParser(description="BP+OSD figures from the post-processor case files.")
    parser.add_argument("--cases", default=osd_cases.CASE_ROOT)
    args = parser.parse_args()
    paths = [p for p in sorted(glob.glob(os.path.join(args.cases, "osd_*_p*.txt"))) if window_of(p)[0]]
    if not paths:
        print("no plain-BP case files found", file=sys.stderr)
        return 1
    print(f"{'case':<14}{'rate':<6}{'build':<7}{'C':>4}{'lambda':>7}{'shots':>7}{'BP fail':>8}"
          f"{'resolved':>9}{'fraction':>9}{'logical':>8}{'failed':>7}{'uncov':>6}{'unsolv':>7}{'cut':>5}"
          f"{'LER BP':>9}{'LER BP+OSD':>11}")
    for path in paths:
        try:
            rows = figures(path)
        except (ValueError, casefiles.FormatError) as error:
            print(f"ERROR: {error}")
            return 1
        for row in rows:
            print(f"{row['case']:<14}{row['rate']:<6}{row['build']:<7}{row['limit']:>4}{row['order']:>7}"
                  f"{row['shots']:>7}{row['failures']:>8}{row['fixed']:>9}{row['fixed'] / row['failures']:>9.3f}"
                  f"{row['logical']:>8}{row['failed']:>7}{row['uncovered']:>6}{row['unsolvable']:>7}{row['cut']:>5}"
                  f"{row['bp']:>9.4f}{row['osd']:>11.4f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
