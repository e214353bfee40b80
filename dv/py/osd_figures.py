#!/usr/bin/env python3
import argparse
import glob
import os
import sys

import numpy as np

import codes
import minsum
import osd_cases


def window_of(path):
    stem = os.path.basename(path)[len("osd_"):-len(".txt")]
    for name, code_name, rounds, _, _ in osd_cases.BP_CASES:
        if stem.startswith(name + "_p"):
            return name, stem[len(name) + 1:], codes.Window(codes.make_code(code_name), rounds)
    return None, None, None


def resolved(h, window, job, correction):
    if not np.array_equal((h.astype(np.int64) @ correction) % 2, job["syndrome"].astype(np.int64)):
        return False
    return not minsum.logical_failure(job["error"] ^ correction, window.logicals)


def figures(path):
    name, label, window = window_of(path)
    case = osd_cases.read_case(path)
    h = case["table"].matrix()
    if not np.array_equal(h, window.matrix()):
        raise ValueError(f"{path}: table is not the {name} window")
    shots, bp_failures, bp_logical = case["shots"]
    if bp_failures != len(case["jobs"]):
        raise ValueError(f"{path}: {len(case['jobs'])} jobs for {bp_failures} plain-BP failures")
    rows = []
    for number, settings in enumerate(case["jobs"][0]["runs"]):
        settings = settings[0]
        for build in ("large", "small"):
            outcomes = [job["runs"][number][1][build] for job in case["jobs"]]
            if any(job["runs"][number][0] != settings for job in case["jobs"]):
                raise ValueError(f"{path}: run {number} settings differ between jobs")
            if all(values[0] == 5 for values in outcomes):
                continue
            fixed = sum(values[0] == 0 and resolved(h, window, job, values[-1])
                        for job, values in zip(case["jobs"], outcomes))
            statuses = [values[0] for values in outcomes]
            cut = sum(values[4] < values[7] for values in outcomes)
            rows.append(dict(case=name, rate=label, build=build, limit=settings.column_limit,
                             order=settings.order, failures=bp_failures, fixed=fixed, cut=cut,
                             uncovered=statuses.count(1), unsolvable=statuses.count(2),
                             logical=statuses.count(0) - fixed,
                             bp=(bp_failures + bp_logical) / shots,
                             osd=(bp_logical + bp_failures - fixed) / shots, shots=shots))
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
          f"{'resolved':>9}{'fraction':>9}{'uncov':>6}{'unsolv':>7}{'logical':>8}{'cut':>5}"
          f"{'LER BP':>9}{'LER BP+OSD':>11}")
    for path in paths:
        for row in figures(path):
            print(f"{row['case']:<14}{row['rate']:<6}{row['build']:<7}{row['limit']:>4}{row['order']:>7}"
                  f"{row['shots']:>7}{row['failures']:>8}{row['fixed']:>9}{row['fixed'] / row['failures']:>9.3f}"
                  f"{row['uncovered']:>6}{row['unsolvable']:>7}{row['logical']:>8}{row['cut']:>5}"
                  f"{row['bp']:>9.4f}{row['osd']:>11.4f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
