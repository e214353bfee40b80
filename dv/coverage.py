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
BUILDS = ("large", "small")
KINDS = ("top", "unit", "osd")
AREAS = 20


class Block:
    def __init__(self, name, list_name, plan_groups):
        self.name = name
        self.list_name = list_name
        self.plan_groups = plan_groups


# the post-processor's figures are kept apart from the decoder's, each over its own runs and files
DECODER = Block("decoder", "chv_{build}.f", ("cg_job", "cg_packet", "cg_commit"))
OSD = Block("post-processor", "chv_osd_{build}.f", ("result_cg", "event_cg"))
BLOCKS = (DECODER, OSD)


# the register front end sits in both blocks and counts in each
SHARED_FILES = {"chv_axil_slave.v", "chv_axil_slave_sva.sv"}


def blocks_of_file(file):
    name = Path(file).name
    if name in SHARED_FILES:
        return (DECODER, OSD)
    return (OSD,) if name.startswith("chv_osd_") else (DECODER,)


def block_of_run(folder):
    kind, _, name = (folder.split("_", 2) + ["", ""])[:3]
    return OSD if kind == "osd" or (kind == "unit" and name.startswith("tb_osd_")) else DECODER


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
    def __init__(self, number, kind, target, pattern=None, arm=None, reason=""):
        self.number = number
        self.kind = kind
        self.target = target
        self.pattern = pattern
        self.arm = arm
        self.reason = reason
        self.lines = set()
        self.used = False
        self.hit = 0

    def covers(self, file, line, arm):
        if self.kind != "rtl" or file != self.target or line not in self.lines:
            return False
        return self.arm is None or self.arm == arm


EXCLUSION_FORMS = ("'rtl/<file> /<pattern>/[@<arm>] <reason>', 'cover <bin> <reason>' "
                   "or 'nocode rtl/<file> <reason>'")


def read_exclusions(path):
    exclusions, errors = [], []
    if not path.exists():
        return exclusions, [f"exclusion file {shown(path)} is missing"]
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        where = f"{shown(path)}:{number}"
        code = re.fullmatch(r"(rtl/\S+)\s+/((?:[^/\\]|\\.)+)/(?:@(\w+))?(?:\s+(.*))?", line)
        other = re.fullmatch(r"(cover|nocode)\s+(\S+)(?:\s+(.*))?", line)
        if code:
            item = Exclusion(number, "rtl", code.group(1), code.group(2), code.group(3), code.group(4) or "")
            source = ROOT / item.target
            if not source.exists():
                errors.append(f"{where}: {item.target} does not exist")
                continue
            try:
                pattern = re.compile(item.pattern)
            except re.error as error:
                errors.append(f"{where}: bad pattern: {error}")
                continue
            text = source.read_text(errors="replace").splitlines()
            item.lines = {index for index, source_line in enumerate(text, 1) if pattern.search(source_line)}
            if not item.lines:
                errors.append(f"{where}: pattern /{item.pattern}/ matches no line of {item.target}")
                continue
        elif other:
            item = Exclusion(number, other.group(1), other.group(2), reason=other.group(3) or "")
        else:
            errors.append(f"{where}: expected {EXCLUSION_FORMS}")
            continue
        if not item.reason.strip():
            errors.append(f"{where}: exclusion without a reason")
            continue
        exclusions.append(item)
    return exclusions, errors


def excluded(exclusions, file, line, arm, count, record):
    for item in exclusions:
        if item.covers(file, line, arm):
            if record:
                item.used = True
                item.hit += count
            return True
    return False


def list_words(raw):
    return raw.split("#", 1)[0].split()


def known_issues(path):
    known = {}
    if path.exists():
        for raw in path.read_text().splitlines():
            words = list_words(raw)
            if len(words) >= 3:
                known[(words[0], words[1])] = " ".join(words[2:])
    return known


def coverage_runs(testlist, coverage_list, known):
    """Runs of the coverage list, with the test list's runs of every included kind and build."""
    errors = []
    listed = []
    for raw in testlist.read_text().splitlines():
        words = list_words(raw)
        if len(words) >= 4 and words[0] in KINDS:
            # every Verilator run starts from a random two-state state, so the marker adds nothing
            words = [word for word in words if word != "start=random"]
            listed.append(words)
    included, own, skipped = set(), [], {}
    for number, raw in enumerate(coverage_list.read_text().splitlines(), 1):
        words = list_words(raw)
        where = f"{shown(coverage_list)}:{number}"
        if not words:
            continue
        if words[0] == "include" and len(words) == 2 and words[1] in BUILDS:
            included |= {("top", words[1]), ("unit", words[1])}
        elif words[0] == "include" and len(words) == 3 and words[1] == "osd" and words[2] in BUILDS:
            included.add(("osd", words[2]))
        elif words[0] == "skip" and len(words) >= 5 and words[1] in KINDS and words[2] in BUILDS:
            if not any(test[:3] == words[1:4] for test in listed):
                errors.append(f"{where}: the test list has no {' '.join(words[1:4])} run")
            skipped[tuple(words[1:4])] = " ".join(words[4:])
        elif len(words) >= 4 and words[0] in KINDS and words[1] in BUILDS:
            if not any(test[:3] == words[:3] for test in listed):
                errors.append(f"{where}: the test list has no {' '.join(words[:3])} run")
            own.append(words)
        else:
            errors.append(f"{where}: expected 'include <build>', 'include osd <build>', "
                          "'skip <kind> <build> <name> <reason>' or '<kind> <build> <name> <seed> [plusargs]'")
    replaced = {tuple(words[:3]) for words in own} | set(skipped)
    runs = [test for test in listed if tuple(test[:2]) in included and tuple(test[:3]) not in replaced]
    runs += own
    # a known failing test leaves incomplete data, so it is reported and left out
    for words in runs:
        reason = known.get((words[2], words[1]))
        if reason:
            skipped[tuple(words[:3])] = f"known issue: {reason}"
    runs = [words for words in runs if (words[2], words[1]) not in known]
    unique = []
    for words in runs:
        if words not in unique:
            unique.append(words)
    return unique, skipped, errors


def run_tests(args, out, runs):
    testlist = out / "testlist.txt"
    testlist.write_text("".join(" ".join(words) + "\n" for words in runs))
    command = [sys.executable, str(ROOT / "dv/run_tests.py"), "--testlist", str(testlist),
               "--known-issues", os.devnull, "--out-dir", str(out), "--jobs", str(args.jobs), "--timeout", str(args.timeout)]
    counts = defaultdict(int)
    for words in runs:
        counts[(block_of_run(run_folder(words)).name, words[1])] += 1
    shares = [f"{count} of the {block} {build} build" for (block, build), count in sorted(counts.items())]
    print(f"running {len(runs)} simulations, {', '.join(shares)}", flush=True)
    return subprocess.run(command, cwd=ROOT).returncode


def rtl_files(block, builds):
    files = set()
    for build in builds:
        for raw in (ROOT / "rtl" / block.list_name.format(build=build)).read_text().splitlines():
            word = raw.strip()
            if word.startswith("rtl/") and word.endswith(".v") and block in blocks_of_file(word):
                files.add(word)
    return sorted(files)


def merge(inputs, merged):
    command = template("COV_MERGE").format(
        output=shlex.quote(str(merged)),
        inputs=" ".join(shlex.quote(str(path)) for path in inputs))
    result = subprocess.run(command, shell=True, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        sys.exit(f"merging the coverage data failed:\n{result.stdout}{result.stderr}")


def annotate(merged, annotated):
    command = template("COV_ANNOTATE").format(
        folder=shlex.quote(str(annotated)), input=shlex.quote(str(merged)))
    subprocess.run(command, shell=True, cwd=ROOT, capture_output=True, text=True)


def code_figures(points, exclusions, arms, block, record=True):
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    for fields, count in points:
        file = fields.get("f", "")
        if not file.startswith("rtl/") or block not in blocks_of_file(file):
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
            if excluded(exclusions, file, line, None, count, record):
                line_skipped += 1
                continue
            line_total += 1
            if count:
                line_hit += 1
            else:
                missed.append(line)
        for (line, _, arm), count in branches[file].items():
            if excluded(exclusions, file, line, arm, count, record):
                branch_skipped += 1
                continue
            branch_total += 1
            if count:
                branch_hit += 1
            else:
                arms.append((file, line, arm))
        figures[file] = (line_hit, line_total, branch_hit, branch_total, line_skipped, branch_skipped, sorted(missed))
    return figures


def unreached_instances(points, exclusions, block):
    counts = defaultdict(int)
    for fields, count in points:
        file = fields.get("f", "")
        kind = fields.get("t")
        if file.startswith("rtl/") and block in blocks_of_file(file) and kind in ("line", "branch"):
            line = int(fields.get("l", 0))
            arm = fields.get("o", "") if kind == "branch" else None
            if not any(item.covers(file, line, arm) for item in exclusions):
                counts[(file, line, fields.get("o", ""), fields.get("h", ""))] += count
    return sorted(key for key, count in counts.items() if count == 0)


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


def cover_figures(points, exclusions, block):
    bins = defaultdict(int)
    for fields, count in points:
        name = fields.get("h", "")
        if fields.get("t") == "covergroup":
            name = name.replace("__vlAnonCG_", "")
            if name.split(".")[0] in block.plan_groups:
                bins[("plan", name)] += count
        elif fields.get("t") == "user" and block in blocks_of_file(fields.get("f", "")):
            file = Path(fields.get("f", "")).name
            bins[("assertion", f"{file}:{fields.get('o', '')}")] += count
    rows = []
    for (kind, name), count in sorted(bins.items()):
        waived = next((item for item in exclusions if item.kind == "cover" and item.target == name), None)
        if waived:
            waived.used = True
            waived.hit += count
        rows.append((kind, name, count, waived))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Measure line, branch and cover-point coverage over the test list.")
    parser.add_argument("--testlist", type=Path, default=ROOT / "dv/tests/testlist.txt")
    parser.add_argument("--coverage-list", type=Path, default=ROOT / "dv/tests/coverage_list.txt")
    parser.add_argument("--known-issues", type=Path, default=ROOT / "dv/tests/known_issues.txt")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv/coverage_exclusions.txt")
    parser.add_argument("--out-dir", type=Path, default=ROOT / "build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit of one simulation in seconds")
    parser.add_argument("--report-only", action="store_true",
                        help="report from the data of the last run without running the tests")
    args = parser.parse_args()

    out = args.out_dir.resolve()
    failures = []
    exclusions, errors = read_exclusions(args.exclusions)
    failures += errors
    for path in (args.testlist, args.coverage_list):
        if not path.exists():
            sys.exit(f"{shown(path)} is missing")
    runs, skipped, errors = coverage_runs(args.testlist, args.coverage_list, known_issues(args.known_issues))
    failures += errors
    if not runs:
        sys.exit(f"{shown(args.coverage_list)} selects no run")

    # simulations
    if not args.report_only:
        template("SIM_COMPILE")
        if out.exists():
            shutil.rmtree(out)
        out.mkdir(parents=True)
        if run_tests(args, out, runs) != 0:
            failures.append("a coverage run failed, so the coverage is incomplete")

    # merge, every run for the annotated sources
    inputs = sorted((out / "sim").glob("*/run_*.dat"))
    if not inputs:
        sys.exit(f"no coverage data under {shown(out / 'sim')}")
    if len(inputs) != len(runs):
        failures.append(f"{len(runs)} simulations were listed but {len(inputs)} left coverage data")
    merge(inputs, out / "merged.dat")
    annotate(out / "merged.dat", out / "annotated")

    report = []
    summary = []
    for block in BLOCKS:
        block_runs = [words for words in runs if block_of_run(run_folder(words)) is block]
        block_inputs = [path for path in inputs if block_of_run(path.parent.name) is block]
        if not block_runs:
            failures.append(f"{shown(args.coverage_list)} selects no run of the {block.name}")
            continue
        if not block_inputs:
            failures.append(f"the {block.name} runs left no coverage data")
            continue
        merged = out / ("merged_osd.dat" if block is OSD else "merged_decoder.dat")
        merge(block_inputs, merged)
        failures += report_block(block, block_runs, block_inputs, read_points(merged), exclusions, args,
                                 report, summary)

    for item in exclusions:
        where = f"{shown(args.exclusions)}:{item.number}"
        if not item.used:
            failures.append(f"{where}: exclusion matches no coverage point")
        elif item.hit and item.kind != "nocode":
            failures.append(f"{where}: excluded point was hit {item.hit} times, so its reason no longer holds")

    report += summary
    for test, reason in skipped.items():
        report.append(f"  not run       {' '.join(test)}: {reason}")
    excluded = defaultdict(int)
    for item in exclusions:
        excluded[item.kind] += 1
    report.append(f"  exclusions    {len(exclusions)} entries: {excluded['rtl']} on code, {excluded['cover']} on cover "
                  f"points, {excluded['nocode']} files without code")

    text = "\n".join(report) + "\n"
    (out / "report.txt").write_text(text)
    print(text, end="")
    print(f"annotated sources in {shown(out / 'annotated')}, report in {shown(out / 'report.txt')}")
    for failure in failures:
        print("FAIL", failure)
    print("coverage", "FAILED" if failures else "PASSED")
    return 1 if failures else 0


def run_folder(words):
    return "_".join(words[:3] if words[0] == "unit" else words[:2])


def report_block(block, runs, inputs, points, exclusions, args, report, summary):
    failures = []
    builds = sorted({words[1] for words in runs})

    # lines and branches
    arms = []
    figures = code_figures(points, exclusions, arms, block)
    for file in rtl_files(block, builds):
        empty = next((item for item in exclusions if item.kind == "nocode" and item.target == file), None)
        if empty:
            empty.used = True
        if empty and file in figures:
            failures.append(f"{shown(args.exclusions)}:{empty.number}: {file} is listed as without code "
                            "but has coverage points")
        elif not empty and file not in figures:
            failures.append(f"{file} has no coverage data")
    if report:
        report.append("")
    report.append(f"{block.name}, {' and '.join(builds)} build")
    report.append(f"{'file':28} {'lines':>14} {'branches':>14} {'excluded':>9}")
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
        failures.append(f"{block.name} line coverage {line_total:.1f} % is below {TARGET:.0f} %")
    if branch_total < TARGET:
        failures.append(f"{block.name} branch coverage {branch_total:.1f} % is below {TARGET:.0f} %")

    report.append("")
    report.append("largest uncovered areas")
    for count, file, first, last in sorted(areas, key=lambda area: (-area[0], area[1], area[2]))[:AREAS]:
        span = f"{first}" if first == last else f"{first}-{last}"
        report.append(f"  {file}:{span} ({count} lines)")

    report.append("")
    report.append("uncovered branch arms")
    for file, line, arm in sorted(arms):
        report.append(f"  {file}:{line} {arm}")

    # per instance, for information only
    build_points = {build: [] for build in builds}
    for path in inputs:
        build = path.parent.name.split("_")[1]
        if build in build_points:
            build_points[build] += read_points(path)
    report.append("")
    report.append("points not reached in these instances of each build")
    for build in builds:
        for file, line, arm, instance in unreached_instances(build_points[build], exclusions, block):
            report.append(f"  {build:5} {file}:{line} {arm} in {instance}")

    # cover points
    report.append("")
    report.append("cover points")
    cover_hit = cover_missed = cover_excluded = 0
    for kind, name, count, waived in cover_figures(points, exclusions, block):
        if waived:
            state = f"excluded, hit {count}" if count else "excluded"
            cover_excluded += 1
        elif count:
            state = f"{count}"
            cover_hit += 1
        else:
            state = "MISSED"
            cover_missed += 1
        report.append(f"  {kind:9} {name:56} {state}")
    if cover_missed:
        failures.append(f"{cover_missed} cover points of the {block.name} were never hit")
    if not any(kind == "plan" for kind, _, _, _ in cover_figures(points, [], block)):
        failures.append(f"the {block.name} runs left no bin of the test plan's covergroups")

    # summary
    excluded_lines = sum(figure[4] for figure in figures.values())
    excluded_arms = sum(figure[5] for figure in figures.values())
    summary.append("")
    summary.append(f"summary of the {block.name}, {' and '.join(builds)} build, "
                   f"{len(inputs)} of {len(runs)} runs with data")
    summary.append(f"  lines         {totals[0]}/{totals[1]} {line_total:.1f} % (target {TARGET:.0f} %)")
    summary.append(f"  branches      {totals[2]}/{totals[3]} {branch_total:.1f} % (target {TARGET:.0f} %)")
    for build in builds:
        build_figures = code_figures(build_points[build], exclusions, [], block, record=False).values()
        hit = [sum(figure[index] for figure in build_figures) for index in range(4)]
        if not hit[1]:
            summary.append(f"  {build + ' build':13} no coverage data")
            failures.append(f"the {build} build of the {block.name} left no coverage data")
            continue
        summary.append(f"  {build + ' build':13} lines {hit[0]}/{hit[1]} {percent(hit[0], hit[1]):.1f} %, "
                       f"branches {hit[2]}/{hit[3]} {percent(hit[2], hit[3]):.1f} %")
    summary.append(f"  cover points  {cover_hit} hit, {cover_missed} missed, {cover_excluded} excluded")
    summary.append(f"  excluded      {excluded_lines} lines, {excluded_arms} branch arms")
    return failures


if __name__ == "__main__":
    sys.exit(main())
