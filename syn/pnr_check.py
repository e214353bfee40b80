#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")
SLACK_LINE = re.compile(r"^slack (\S+) (\S+) worst (\S+) total (\S+)$")
NETS_LINE = re.compile(r"^nets (\d+) unrouted (\d+)$")
DRC_METRIC = "detailedroute__route__drc_errors"


def read_signoff(path, failures):
    slacks = {}
    nets = None
    if not path.exists():
        failures.append(f"{path} is missing")
        return slacks, nets
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        slack = SLACK_LINE.match(line)
        count = NETS_LINE.match(line)
        try:
            if slack:
                corner, check, worst, total = slack.groups()
                slacks[(corner, check)] = (float(worst), float(total))
                continue
            if count:
                nets = (int(count.group(1)), int(count.group(2)))
                continue
        except ValueError:
            pass
        failures.append(f"{path}:{number}: unparsed line '{line}'")
    return slacks, nets


def read_drc(logs, reports, failures):
    metrics = logs / "5_2_route.json"
    if not metrics.exists():
        failures.append(f"{metrics} is missing")
        return None
    try:
        value = json.loads(metrics.read_text()).get(DRC_METRIC)
    except json.JSONDecodeError as error:
        failures.append(f"{metrics}: {error}")
        return None
    if not isinstance(value, int):
        failures.append(f"{metrics} has no integer {DRC_METRIC}")
        return None
    uncounted = json.loads(metrics.read_text()).get(DRC_METRIC + "_not_counted", 0)
    if uncounted != 0:
        failures.append(f"{metrics}: {uncounted} DRC violations not counted")
    listing = reports / "5_route_drc.rpt"
    if listing.exists() and listing.read_text().strip() and value == 0:
        failures.append(f"{listing} lists violations, the metric counts none")
    return value


def main():
    parser = argparse.ArgumentParser(description="Pass or fail a layout from the flow's reports.")
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    args = parser.parse_args()

    failures = []
    slacks, nets = read_signoff(args.reports / "6_signoff.rpt", failures)
    drc = read_drc(args.logs, args.reports, failures)

    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                failures.append(f"no {check} slack for corner {corner}")
                continue
            worst, total = slacks[(corner, check)]
            print(f"{corner:5} {check:5} worst {worst:+.3f} ns, total negative {total:.3f} ns")
            if worst < 0:
                failures.append(f"negative {check} slack at corner {corner}: {worst:.3f} ns")
    if nets is None:
        failures.append("no count of routed nets")
    else:
        print(f"signal nets {nets[0]}, unrouted {nets[1]}")
        if nets[0] == 0:
            failures.append("no signal net was counted")
        if nets[1] != 0:
            failures.append(f"{nets[1]} nets are not routed")
    if drc is not None:
        print(f"router DRC violations {drc}")
        if drc != 0:
            failures.append(f"{drc} DRC violations after routing")

    for failure in failures:
        print(f"FAIL: {failure}")
    print("layout passed" if not failures else "layout failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
