#!/usr/bin/env python3
"""Print the figures of one layout run and fail it on a miss or a missing report."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SLACK_LINE = re.compile(
    r"^slack (\S+) (setup|hold) wns (-?[0-9.]+|inf|-inf) tns (-?[0-9.]+|inf|-inf)$")
NETS_LINE = re.compile(r"^nets signal (\d+) unrouted (\d+)$")
INSTANCES_LINE = re.compile(r"^instances cells (\d+) macros (\d+)$")
UNROUTED_LINE = re.compile(r"^unrouted_net \S+$")
DRC_VIOLATION = re.compile(r"^\s*violation type:", re.IGNORECASE)


def read_signoff(path):
    slack = {}
    nets = None
    instances = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if match := SLACK_LINE.match(line):
            corner, check, wns, tns = match.groups()
            slack[(corner, check)] = (float(wns), float(tns))
        elif match := NETS_LINE.match(line):
            nets = tuple(int(value) for value in match.groups())
        elif match := INSTANCES_LINE.match(line):
            instances = tuple(int(value) for value in match.groups())
        elif line and not UNROUTED_LINE.match(line):
            raise ValueError(f"{path}:{number}: unread line: {line}")

    missing = [f"slack {corner} {check}" for corner in CORNERS for check in CHECKS
               if (corner, check) not in slack]
    if nets is None:
        missing.append("nets")
    if instances is None:
        missing.append("instances")
    if missing:
        raise ValueError(f"{path}: missing sections: {', '.join(missing)}")
    return slack, nets, instances


def count_drc(path):
    return sum(1 for line in path.read_text().splitlines() if DRC_VIOLATION.match(line))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", type=Path, help="report folder of the run")
    args = parser.parse_args()

    signoff = args.reports / "dof_signoff.rpt"
    drc = args.reports / "5_route_drc.rpt"
    for path in (signoff, drc):
        if not path.is_file():
            print(f"missing report: {path}")
            return 1

    try:
        slack, nets, instances = read_signoff(signoff)
    except ValueError as error:
        print(error)
        return 1
    violations = count_drc(drc)

    failures = []
    print(f"cells {instances[0]}")
    print(f"macros {instances[1]}")
    print(f"signal_nets {nets[0]}")
    print(f"unrouted_nets {nets[1]}")
    print(f"drc_violations {violations}")
    for corner in CORNERS:
        for check in CHECKS:
            wns, tns = slack[(corner, check)]
            print(f"{check}_wns_ps {corner} {wns:.1f}")
            print(f"{check}_tns_ps {corner} {tns:.1f}")
            if wns < 0:
                failures.append(f"{check} slack at {corner}")
    if nets[1]:
        failures.append("unrouted nets")
    if violations:
        failures.append("router DRC violations")

    if failures:
        print(f"layout: FAILED ({', '.join(failures)})")
        return 1
    print("layout: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
