#!/usr/bin/env python3
import argparse
import os
import re
import shlex
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TARGET = 90.0
PLAN_GROUPS = ("cg_job", "cg_packet", "cg_commit")
AREAS = 20


def template(name):
    value = os.environ.get(name, "").strip()
    if not value:
        sys.exit(f"{name} is not set: run coverage through 'make coverage', which takes it from tools/tools.mk")
    return value


def shown(path):
    return path.relative_to(ROOT) if path.is_relative_to(ROOT) else path


def spans(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_points(path):
    points = []
    for raw in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", raw)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


class Exclusion:
    def __init__(self, number, kind, target, first, last, arm, reason):
        self.number = number
        self.kind = kind
        self.target = target
        self.first = first
        self.last = last
        self.arm = arm
        self.reason = reason
        self.used = False

    def covers(self, file, line, arm):
        if self.kind != "rtl" or file != self.target or not self.first <= line <= self.last:
            return False
        return self.arm is None or self.arm == arm


def read_exclusions(path):
    exclusions, errors = [], []
    if not path.exists():
        return exclusions, errors
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 1)
        reason = words[1].strip() if len(words) > 1 else ""
        if len(words) < 2 and words[0] == "cover":
            errors.append(f"{shown(path)}:{number}: expected 'cover <name> <reason>'")
            continue
        if words[0] == "cover":
            name, _, reason = words[1].partition(" ")
            item = Exclusion(number, "cover", name, 0, 0, None, reason.strip())
        else:
            match = re.fullmatch(r"(rtl/[^:\s]+):(\d+)(?:-(\d+))?(?:@(\w+))?", words[0])
            if not match:
                errors.append(f"{shown(path)}:{number}: expected 'rtl/<file>:<line>[-<line>][@<arm>] <reason>'")
                continue
            first = int(match.group(2))
            last = int(match.group(3) or first)
            item = Exclusion(number, "rtl", match.group(1), first, last, match.group(4), reason)
        if not item.reason:
            errors.append(f"{shown(path)}:{number}: exclusion without a reason")
            continue
        exclusions.append(item)
    return exclusions, errors


def excluded(exclusions, file, line, arm=None):
    for item in exclusions:
        if item.covers(file, line, arm):
            item.used = True
            return True
    return False


def run_tests(args, out):
    testlist = out / "testlist.txt"
    kept = []
    for raw in (ROOT / "dv/tests/testlist.txt").read_text().splitlines():
        words = raw.split("#", 1)[0].split()
        if len(words) >= 4 and words[0] in ("top", "unit") and words[1] == args.build:
            kept.append(raw)
    testlist.write_text("\n".join(kept) + "\n")
    command = [sys.executable, str(ROOT / "dv/run_tests.py"), "--testlist", str(testlist),
               "--out-dir", str(out), "--jobs", str(args.jobs), "--timeout", str(args.timeout)]
    print("running", len(kept), "simulations of the", args.build, "build", flush=True)
    return subprocess.run(command, cwd=ROOT).returncode, len(kept)


def merge(out):
    inputs = sorted((out / "sim").glob("*/run_*.dat"))
    merged = out / "merged.dat"
    if inputs:
        command = template("COV_MERGE").format(
            output=shlex.quote(str(merged)),
            inputs=" ".join(shlex.quote(str(path)) for path in inputs))
        result = subprocess.run(command, shell=True, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0 or not merged.exists():
            sys.exit(f"merging the coverage data failed:\n{result.stdout}{result.stderr}")
        annotated = out / "annotated"
        command = template("COV_ANNOTATE").format(
            folder=shlex.quote(str(annotated)), input=shlex.quote(str(merged)))
        subprocess.run(command, shell=True, cwd=ROOT, capture_output=True, text=True)
    return inputs, merged


def code_figures(points, exclusions, arms):
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    for fields, count in points:
        file = fields.get("f", "")
        if not file.startswith("rtl/"):
            continue
        kind = fields.get("t")
        if kind == "line":
            for line in spans(fields.get("S", fields.get("l", ""))):
                lines[file][line] = max(lines[file][line], count)
        elif kind == "branch":
            key = (int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
            branches[file][key] += count

    figures = {}
    for file in sorted(set(lines) | set(branches)):
        line_hit = line_total = branch_hit = branch_total = 0
        line_skipped = branch_skipped = 0
        missed = []
        for line, count in lines[file].items():
            if excluded(exclusions, file, line):
                line_skipped += 1
                continue
            line_total += 1
            if count:
                line_hit += 1
            else:
                missed.append(line)
        for (line, _, arm), count in branches[file].items():
            if excluded(exclusions, file, line, arm):
                branch_skipped += 1
                continue
            branch_total += 1
            if count:
                branch_hit += 1
            else:
                arms.append((file, line, arm))
        figures[file] = (line_hit, line_total, branch_hit, branch_total, line_skipped, branch_skipped, sorted(missed))
    return figures


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def runs_of(missed):
    runs = []
    for line in missed:
        if runs and line - runs[-1][1] <= 2:
            runs[-1][1] = line
            runs[-1][2] += 1
        else:
            runs.append([line, line, 1])
    return runs


def cover_figures(points, exclusions):
    bins = defaultdict(int)
    for fields, count in points:
        name = fields.get("h", "")
        if fields.get("t") == "covergroup":
            name = name.replace("__vlAnonCG_", "")
            if name.split(".")[0] in PLAN_GROUPS:
                bins[("plan", name)] += count
        elif fields.get("t") == "user":
            file = Path(fields.get("f", "")).name
            bins[("assertion", f"{file}:{fields.get('o', '')}")] += count
    rows = []
    for (kind, name), count in sorted(bins.items()):
        waived = next((item for item in exclusions if item.kind == "cover" and item.target == name), None)
        if waived:
            waived.used = True
        rows.append((kind, name, count, waived))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Measure line, branch and cover-point coverage over the test list.")
    parser.add_argument("--build", default="small", choices=("small", "large"))
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv/coverage_exclusions.txt")
    parser.add_argument("--out-dir", type=Path, default=ROOT / "build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    # builds for coverage run at low optimization, so the longest searches need more than the usual limit
    parser.add_argument("--timeout", type=int, default=2400, help="wall-clock limit of one simulation in seconds")
    parser.add_argument("--report-only", action="store_true",
                        help="report from the data of the last run without running the tests")
    args = parser.parse_args()

    out = args.out_dir.resolve()
    failures = []
    exclusions, errors = read_exclusions(args.exclusions)
    failures += errors

    # simulations
    expected = None
    if not args.report_only:
        template("SIM_COMPILE")
        if out.exists():
            shutil.rmtree(out)
        out.mkdir(parents=True)
        status, expected = run_tests(args, out)
        if status != 0:
            failures.append("the test list did not pass, so its coverage is incomplete")

    # merge
    inputs, merged = merge(out)
    if not inputs:
        sys.exit(f"no coverage data under {shown(out / 'sim')}")
    if expected is not None and len(inputs) != expected:
        failures.append(f"{expected} simulations ran but {len(inputs)} left coverage data")
    points = read_points(merged)

    # lines and branches
    arms = []
    figures = code_figures(points, exclusions, arms)
    report = [f"{'file':28} {'lines':>14} {'branches':>14} {'excluded':>9}"]
    totals = [0, 0, 0, 0]
    areas = []
    for file, (lh, lt, bh, bt, ls, bs, missed) in figures.items():
        totals = [totals[0] + lh, totals[1] + lt, totals[2] + bh, totals[3] + bt]
        report.append(f"{Path(file).name:28} {lh:5}/{lt:<5} {percent(lh, lt):5.1f} "
                      f"{bh:5}/{bt:<5} {percent(bh, bt):5.1f} {ls + bs:9}")
        areas += [(count, file, first, last) for first, last, count in runs_of(missed)]
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    report.append(f"{'total':28} {totals[0]:5}/{totals[1]:<5} {line_total:5.1f} "
                  f"{totals[2]:5}/{totals[3]:<5} {branch_total:5.1f}")
    if line_total < TARGET:
        failures.append(f"line coverage {line_total:.1f} % is below {TARGET:.0f} %")
    if branch_total < TARGET:
        failures.append(f"branch coverage {branch_total:.1f} % is below {TARGET:.0f} %")

    report.append("")
    report.append("largest uncovered areas")
    for count, file, first, last in sorted(areas, key=lambda area: (-area[0], area[1], area[2]))[:AREAS]:
        span = f"{first}" if first == last else f"{first}-{last}"
        report.append(f"  {file}:{span} ({count} lines)")

    report.append("")
    report.append("uncovered branch arms")
    for file, line, arm in sorted(arms):
        report.append(f"  {file}:{line} {arm}")

    # cover points
    report.append("")
    report.append("cover points")
    missing = 0
    for kind, name, count, waived in cover_figures(points, exclusions):
        if count:
            state = f"{count}"
        elif waived:
            state = "excluded"
        else:
            state = "MISSED"
            missing += 1
        report.append(f"  {kind:9} {name:56} {state}")
    if missing:
        failures.append(f"{missing} cover points were never hit")

    for item in exclusions:
        if not item.used:
            failures.append(f"{shown(args.exclusions)}:{item.number}: exclusion matches no coverage point")

    text = "\n".join(report) + "\n"
    (out / "report.txt").write_text(text)
    print(text, end="")
    print(f"annotated sources in {shown(out / 'annotated')}, report in {shown(out / 'report.txt')}")
    for failure in failures:
        print("FAIL", failure)
    print("coverage", "FAILED" if failures else "PASSED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
