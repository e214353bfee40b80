#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
KINDS = ("py", "unit", "top", "osd", "win", "winsys")
BUILDS = ("large", "small")
TOP_FILES = "dv/tb/tb_top.f"
GATE_FILES = "dv/tb/tb_gate.f"
TOP_MODULE = "tb_top"
OSD_FILES = "dv/osd/tb_osd_top.f"
OSD_GATE_FILES = "dv/osd/tb_osd_gate.f"
OSD_MODULE = "tb_osd_top"
WIN_FILES = "dv/win/tb_win_top.f"
WIN_MODULE = "tb_win_top"
WINSYS_FILES = "dv/winsys/tb_win_sys.f"
WINSYS_MODULE = "tb_win_sys"
STARTS = ("random",)

BAD_LINE = re.compile(r"^(\[\d+\]\s*)?%?(ERROR|FATAL|Error|Fatal)\b")
PASS_LINE = re.compile(r"^\s*TEST PASSED\b")
PYTEST_PASSED = re.compile(r"\b\d+ passed\b")


@dataclass
class Test:
    kind: str
    build: str
    name: str
    seed: str
    plusargs: list
    start: str = ""
    label: str = ""
    log: Path = None
    status: str = ""
    reason: str = ""
    seconds: float = 0.0
    known: str = ""

    @property
    def key(self):
        if self.kind == "unit":
            return ("unit", self.build, self.name)
        return (self.kind, self.build)


@dataclass
class Build:
    key: tuple
    work: Path
    filelist: Path
    top: str
    log: Path
    error: str = ""
    missing: list = field(default_factory=list)


def read_lines(path):
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if line:
            yield number, line.split()


def read_testlist(path):
    tests = []
    for number, words in read_lines(path):
        if len(words) < 4 or words[0] not in KINDS:
            sys.exit(f"{path}:{number}: expected '<kind> <build> <name> <seed> [start=random] [plusargs]', "
                     f"kind one of {KINDS}")
        kind, build, name, seed = words[:4]
        if kind != "py" and build not in BUILDS:
            sys.exit(f"{path}:{number}: build must be one of {BUILDS}")
        if not seed.isdigit():
            sys.exit(f"{path}:{number}: seed must be a decimal number")
        start, plusargs = "", []
        for word in words[4:]:
            if word.startswith("+"):
                plusargs.append(word)
            elif word.startswith("start=") and word[len("start="):] in STARTS and kind in ("top", "osd", "win") and not start:
                start = word[len("start="):]
            else:
                sys.exit(f"{path}:{number}: '{word}' is neither a plusarg nor a start marker of a top-level test "
                         f"(start={'|'.join(STARTS)})")
        tests.append(Test(kind, build, name, seed, plusargs, start))
    return tests


def read_known_issues(path):
    known = {}
    if path.exists():
        for number, words in read_lines(path):
            if len(words) < 3:
                sys.exit(f"{path}:{number}: expected '<name> <build> <reason>'")
            known[(words[0], words[1])] = " ".join(words[2:])
    return known


def run_logged(command, log, timeout, env=None):
    header = f"# {command}\n"
    start = time.monotonic()
    with open(log, "w") as out:
        out.write(header)
        out.flush()
        process = subprocess.Popen(
            command,
            shell=True,
            cwd=ROOT,
            env=env,
            stdin=subprocess.DEVNULL,
            stdout=out,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            returncode = process.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            returncode = process.wait()
            timed_out = True
    text = log.read_text(errors="replace")[len(header):]
    return returncode, timed_out, text, time.monotonic() - start


def template(name):
    value = os.environ.get(name, "").strip()
    if not value:
        sys.exit(f"{name} is not set: run the tests through 'make test', which takes it from tools/tools.mk")
    return value


def shown(path):
    return path.relative_to(ROOT) if path.is_relative_to(ROOT) else path


def rtl_names(kind, build):
    if kind in ("osd", "win"):
        return [f"chv_{kind}_{build}"]
    if kind == "winsys":
        # the decoder's list first; the shared RAM and register front-end files repeat, which
        # elaboration accepts
        return [f"chv_{build}", f"chv_win_{build}"]
    return [f"chv_{build}"]


def moved_rtl_list(name, rtl_dir, work):
    moved = []
    for line in (rtl_dir / f"{name}.f").read_text().splitlines():
        word = line.strip()
        if word == "+incdir+rtl":
            line = f"+incdir+{rtl_dir}"
        elif word.startswith("rtl/"):
            line = str(rtl_dir / word[len("rtl/"):])
        moved.append(line)
    path = work / f"{name}.f"
    path.write_text("\n".join(moved) + "\n")
    return path


def prepare_build(key, sim_root, rtl_dir=None, netlist=None):
    kind, build = key[0], key[1]
    work = sim_root / "_".join(key)
    work.mkdir(parents=True, exist_ok=True)
    names = rtl_names(kind, build)
    rtl_lists, missing = [], []
    for name in names:
        if rtl_dir and (rtl_dir / f"{name}.f").exists():
            rtl_lists.append(str(moved_rtl_list(name, rtl_dir, work)))
        else:
            rtl_lists.append(f"rtl/{name}.f")
            if rtl_dir:
                missing.append(str(rtl_dir / f"{name}.f"))
    if netlist and kind == "osd":
        # every checker of the post-processor names signals inside it, so none is bound to a netlist
        rtl_lists, bench_list, top = [str(netlist)], OSD_GATE_FILES, OSD_MODULE
    elif netlist:
        # unit checkers look inside the units, so only the port checker is bound to a netlist
        rtl_lists, bench_list, top = [str(netlist)], GATE_FILES, TOP_MODULE
    elif kind == "top":
        bench_list, top = TOP_FILES, TOP_MODULE
    elif kind == "osd":
        bench_list, top = OSD_FILES, OSD_MODULE
    elif kind == "win":
        bench_list, top = WIN_FILES, WIN_MODULE
    elif kind == "winsys":
        bench_list, top = WINSYS_FILES, WINSYS_MODULE
    else:
        bench_list, top = f"dv/unit/{key[2]}.f", key[2]
    filelist = work / "files.f"
    filelist.write_text("".join(f"-f {name}\n" for name in rtl_lists + [bench_list]))
    missing += [name for name in rtl_lists + [bench_list] if not (ROOT / name).exists()]
    return Build(key, work, filelist, top, work / "compile.log", missing=missing)


def compile_build(target, compile_template, timeout):
    if target.missing:
        target.error = "missing " + ", ".join(target.missing)
        target.log.write_text(target.error + "\n")
        return target
    command = compile_template.format(
        filelist=shlex.quote(str(target.filelist)),
        top=target.top,
        work=shlex.quote(str(target.work)),
    )
    returncode, timed_out, _, _ = run_logged(command, target.log, timeout)
    if timed_out:
        target.error = f"compile timed out after {timeout} s"
    elif returncode != 0:
        target.error = f"compile failed with exit code {returncode}"
    return target


def judge(test, returncode, timed_out, text, timeout):
    if timed_out:
        return f"timed out after {timeout} s"
    if returncode != 0:
        return f"exit code {returncode}"
    lines = text.splitlines()
    if test.kind == "py":
        if not any(PYTEST_PASSED.search(line) for line in lines):
            return "pytest ran no test"
        return ""
    bad = next((line.strip() for line in lines if BAD_LINE.match(line)), None)
    if bad:
        return bad[:160]
    if not any(PASS_LINE.match(line) for line in lines):
        return "no TEST PASSED line"
    return ""


def start_flags(test):
    if not test.start:
        return ""
    flags = template("SIM_START_" + test.start.upper()).format(seed=test.seed)
    if test.kind in ("osd", "win"):
        # the template names the decoder's top level as the two-state module
        flags = re.sub(r"\bchv_top\b", f"chv_{test.kind}_top", flags)
    return flags


def run_test(test, targets, run_template, timeout):
    if test.kind == "py":
        env = dict(os.environ, CHV_SEED=test.seed)
        python = shlex.quote(os.environ.get("PYTHON") or sys.executable)
        command = f"{python} -m pytest -q -p no:cacheprovider {shlex.quote('dv/py/' + test.name)}"
    else:
        env = None
        target = targets[test.key]
        if target.error:
            test.status, test.reason = "FAIL", f"{target.error} (see {shown(target.log)})"
            return test
        plusargs = [f"+SEED={test.seed}"] + test.plusargs
        if test.kind in ("top", "osd", "win", "winsys"):
            plusargs.insert(0, f"+TEST={test.name}")
        if test.start and "{start}" not in run_template:
            test.status, test.reason = "FAIL", "the run template has no {start} field for the start marker"
            return test
        command = run_template.format(
            filelist=shlex.quote(str(target.filelist)),
            top=target.top,
            work=shlex.quote(str(target.work)),
            seed=test.seed,
            start=start_flags(test),
            plusargs=" ".join(shlex.quote(arg) for arg in plusargs),
        )
    returncode, timed_out, text, test.seconds = run_logged(command, test.log, timeout, env)
    test.reason = judge(test, returncode, timed_out, text, timeout)
    test.status = "FAIL" if test.reason else "PASS"
    return test


def main():
    parser = argparse.ArgumentParser(description="Run the test list and report one line per test.")
    parser.add_argument("--testlist", type=Path, default=ROOT / "dv/tests/testlist.txt")
    parser.add_argument("--known-issues", type=Path, default=ROOT / "dv/tests/known_issues.txt")
    parser.add_argument("--kind", choices=KINDS, help="run only tests of this kind")
    parser.add_argument("--build", choices=BUILDS, help="run only simulations of this build")
    parser.add_argument("--name", help="run only tests whose name matches this regular expression")
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("TEST_TIMEOUT", "900")),
                        help="wall-clock limit of one test in seconds")
    parser.add_argument("--compile-timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--rtl-dir", type=Path, help="simulate the RTL in this folder instead of rtl/")
    parser.add_argument("--netlist", type=Path,
                        help="file list of a gate-level netlist and its cell models, for the top-level tests "
                             "of one build (with --kind osd, of the post-processor)")
    parser.add_argument("--out-dir", type=Path, default=ROOT / "build",
                        help="folder for the logs and simulation builds")
    args = parser.parse_args()

    if not args.testlist.exists():
        sys.exit(f"test list {args.testlist} is missing")
    tests = read_testlist(args.testlist)
    known = read_known_issues(args.known_issues)

    # selection
    selected, skipped = [], []
    for test in tests:
        if args.kind and test.kind != args.kind:
            skipped.append((test, f"kind is not {args.kind}"))
        elif args.netlist and test.kind not in ("top", "osd"):
            skipped.append((test, "a netlist runs top-level tests only"))
        elif args.netlist and test.start:
            skipped.append((test, "a netlist starts from unknown values only"))
        elif args.build and test.kind != "py" and test.build != args.build:
            skipped.append((test, f"build is not {args.build}"))
        elif args.name and not re.search(args.name, test.name):
            skipped.append((test, f"name does not match {args.name}"))
        else:
            selected.append(test)
    if not selected:
        print("no test selected")
        print(f"0 passed, 0 failed, {len(skipped)} skipped" if skipped else "0 passed, 0 failed")
        return 1

    # logs
    out_dir = args.out_dir.resolve()
    rtl_dir = args.rtl_dir.resolve() if args.rtl_dir else None
    netlist = args.netlist.resolve() if args.netlist else None
    if netlist and not args.build:
        sys.exit("--netlist needs --build, because a netlist is of one build")
    log_root = out_dir / "tests"
    log_root.mkdir(parents=True, exist_ok=True)
    for index, test in enumerate(selected):
        test.label = f"{test.kind} {test.build} {test.name} {test.seed}"
        stem = f"{test.kind}_{test.build}_{test.name}_{test.seed}".replace("/", "-").replace(":", "-")
        if test.start:
            test.label += f" start={test.start}"
            stem += f"_{test.start}"
        if any(other.label == test.label for other in selected[:index]):
            stem += f"_{index}"
        test.log = log_root / f"{stem}.log"
        test.known = known.get((test.name, test.build), "")

    needs_simulator = any(test.kind != "py" for test in selected)
    run_template = template("SIM_RUN") if needs_simulator else ""
    for start in sorted({test.start for test in selected if test.start}):
        template("SIM_START_" + start.upper())
    compile_template = template("SIM_COMPILE") if needs_simulator else ""
    sim_root = out_dir / "sim"
    targets = {}
    printing = threading.Lock()

    def show(line):
        with printing:
            print(line, flush=True)

    def finished(future, test):
        if future.exception():
            test.status, test.reason = "FAIL", f"runner error: {future.exception()!r}"
        status = test.status
        if test.known and status == "FAIL":
            status = "KNOWN"
        line = f"{status:5} {test.label} ({test.seconds:.1f} s)"
        if test.reason:
            line += f": {test.reason}"
        if test.known and test.status == "PASS":
            line += ": listed as known failing, remove it from the known issues"
        show(line)

    # a build's runs start as soon as its compile ends
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as run_pool:
        def start_runs(tests):
            for test in tests:
                future = run_pool.submit(run_test, test, targets, run_template, args.timeout)
                future.add_done_callback(lambda done, test=test: finished(done, test))

        def compiled(future, target):
            if future.exception():
                target.error = f"runner error: {future.exception()!r}"
            targets[target.key] = target
            state = f"failed: {target.error}" if target.error else "done"
            show(f"compile {' '.join(target.key)} {state}")
            start_runs([test for test in selected if test.kind != "py" and test.key == target.key])

        start_runs([test for test in selected if test.kind == "py"])
        keys = sorted({test.key for test in selected if test.kind != "py"})
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as compile_pool:
            for key in keys:
                target = prepare_build(key, sim_root, rtl_dir, netlist)
                future = compile_pool.submit(compile_build, target, compile_template, args.compile_timeout)
                future.add_done_callback(lambda done, target=target: compiled(done, target))

    for test in selected:
        if not test.status:
            test.status, test.reason = "FAIL", "did not run"
            show(f"FAIL  {test.label}: did not run")

    passed = sum(test.status == "PASS" for test in selected)
    known_failing = sum(test.status == "FAIL" and bool(test.known) for test in selected)
    failed = sum(test.status == "FAIL" and not test.known for test in selected)
    print(f"logs in {shown(log_root)}")
    if known_failing:
        print(f"{known_failing} known failing, not counted")
    for test, reason in skipped:
        print(f"skipped {test.kind} {test.build} {test.name} {test.seed}: {reason}")
    summary = f"{passed} passed, {failed} failed"
    if skipped:
        summary += f", {len(skipped)} skipped"
    print(summary)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
