#!/usr/bin/env python3
"""Figures of one layout run, the table of a run over every unit, or the stores of a netlist.

Each fails on a miss or a missing report."""

import argparse
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
FLOP_MAX_BITS = 4096

SLACK_LINE = re.compile(
    r"^slack (\S+) (setup|hold) wns (-?[0-9.]+|inf|-inf) tns (-?[0-9.]+|inf|-inf)$")
NETS_LINE = re.compile(r"^nets signal (\d+) unrouted (\d+)$")
CONSTRAINTS_LINE = re.compile(r"^constraints findings (\d+)$")
WIRING_LINE = re.compile(r"^wiring faults (\d+)$")
INSTANCES_LINE = re.compile(r"^instances cells (\d+) macros (\d+)$")
UNROUTED_LINE = re.compile(r"^unrouted_net \S+$")
DRC_VIOLATION = re.compile(r"^\s*violation type:", re.IGNORECASE)
# worst slack where no path is timed
UNTIMED_SLACK = 1e20
STEP_TIME = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*"
                       r"Peak memory: (\d+)KB\.$")

# flow steps in order, by the prefix of their log
STEPS = (("1_", "synthesis"), ("2_", "floorplan"), ("3_", "placement"), ("4_", "clock tree"),
         ("5_1", "global route"), ("5_2", "detailed route"), ("5_3", "fill cells"),
         ("6_", "finish"))

# a register and a bit of a store in registers, the array of a RAM wrapper
# (memory) or of a FIFO (entries)
REGISTER = re.compile(r"^\s*(DFF|SDF|ASYNC_DFF)\S*\s+\\?(\S+)")
STORE_BIT = re.compile(r"^(\S+)\.(memory|entries)\[\d+\]")


def read_signoff(path):
    slack = {}
    nets = None
    instances = None
    constraints = None
    wiring = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if match := SLACK_LINE.match(line):
            corner, check, wns, tns = match.groups()
            slack[(corner, check)] = (float(wns), float(tns))
        elif match := NETS_LINE.match(line):
            nets = tuple(int(value) for value in match.groups())
        elif match := CONSTRAINTS_LINE.match(line):
            constraints = int(match.group(1))
        elif match := WIRING_LINE.match(line):
            wiring = int(match.group(1))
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
    if constraints is None:
        missing.append("constraints")
    if wiring is None:
        missing.append("wiring")
    if missing:
        raise ValueError(f"{path}: missing sections: {', '.join(missing)}")
    return slack, nets, instances, constraints, wiring


def constraint_findings(path):
    # each finding with its first pins
    findings = []
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        if not line[0].isspace():
            findings.append([line.strip()])
        elif findings and len(findings[-1]) < 6:
            findings[-1].append(line.strip())
    return findings


def count_drc(path):
    return sum(1 for line in path.read_text().splitlines() if DRC_VIOLATION.match(line))


def route_metrics(path):
    # the router's own DRC count, to cross-check the report, and its antenna
    # violations
    metrics = json.loads(path.read_text())
    counts = [value for name, value in metrics.items()
              if name.startswith("detailedroute__route__drc_errors") and "__iter" not in name]
    if not counts:
        raise ValueError(f"{path}: no DRC count")
    antenna = metrics.get("detailedroute__antenna__violating__nets")
    if antenna is None:
        raise ValueError(f"{path}: no antenna count")
    return sum(counts), antenna


def step_figures(logs):
    # wall time summed and the largest peak memory over the step logs
    seconds = 0.0
    peak_kb = 0
    last_step = None
    for log in sorted(logs.glob("*.log")):
        for prefix, step in STEPS:
            if log.name.startswith(prefix):
                last_step = step
        for line in log.read_text(errors="replace").splitlines():
            if match := STEP_TIME.match(line):
                hours, minutes, secs, memory = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak_kb = max(peak_kb, int(memory))
    return seconds, peak_kb, last_step


def layout(args):
    seconds, peak_kb, last_step = step_figures(args.logs)
    if last_step is None:
        print(f"missing logs: {args.logs}")
        print("layout: FAILED (no step logged)")
        return 1
    print(f"flow_minutes {seconds / 60:.1f}")
    print(f"flow_peak_memory_mb {peak_kb // 1024}")
    print(f"last_step {last_step.replace(' ', '_')}")

    signoff = args.reports / "dof_signoff.rpt"
    constraints = args.reports / "dof_constraints.rpt"
    drc = args.reports / "5_route_drc.rpt"
    metrics = args.logs / "5_2_route.json"
    for path in (signoff, constraints, drc, metrics):
        if not path.is_file():
            print(f"missing report: {path}")
            print(f"layout: FAILED (last step logged: {last_step})")
            return 1

    try:
        slack, nets, instances, constraint_count, wiring_faults = read_signoff(signoff)
        metric_violations, antenna_nets = route_metrics(metrics)
    except ValueError as error:
        print(error)
        print("layout: FAILED (a report is incomplete)")
        return 1
    violations = count_drc(drc)
    findings = constraint_findings(constraints)

    failures = []
    print(f"cells {instances[0]}")
    print(f"macros {instances[1]}")
    print(f"signal_nets {nets[0]}")
    print(f"unrouted_nets {nets[1]}")
    print(f"wiring_faults {wiring_faults}")
    print(f"drc_violations {violations}")
    print(f"antenna_violating_nets {antenna_nets}")
    print(f"constraint_findings {constraint_count}")
    for finding in findings:
        print(f"  {' '.join(finding)}")
    for corner in CORNERS:
        for check in CHECKS:
            wns, tns = slack[(corner, check)]
            print(f"{check}_wns_ps {corner} {wns:.1f}")
            print(f"{check}_tns_ps {corner} {tns:.1f}")
            if abs(wns) >= UNTIMED_SLACK:
                failures.append(f"no {check} path timed at {corner}")
            elif wns < 0:
                failures.append(f"{check} slack at {corner}")
    if nets[1]:
        failures.append("unrouted nets")
    if wiring_faults:
        failures.append("wiring faults")
    if violations:
        failures.append("router DRC violations")
    if metric_violations != violations:
        failures.append(f"router counted {metric_violations} DRC violations, the report "
                        f"lists {violations}")
    if antenna_nets:
        failures.append("antenna violations")
    if constraint_count or findings:
        failures.append("constraint findings")

    if failures:
        print(f"layout: FAILED ({', '.join(failures)})")
        return 1
    print("layout: passed")
    return 0


def read_figures(path):
    # "name value" lines of a summary or of a run's figures; other lines are
    # left out
    figures = {}
    if not path.is_file():
        return None
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            figures[words[0]] = words[1]
        elif len(words) == 3 and words[1] in CORNERS:
            figures[f"{words[0]} {words[1]}"] = words[2]
    return figures


def verdict(path, prefix):
    # last line of a summary, such as "layout: FAILED (setup slack at WC)"
    if not path.is_file():
        return None
    lines = path.read_text().splitlines()
    if not lines or not lines[-1].startswith(prefix):
        return None
    return lines[-1][len(prefix):].strip()


def exit_code(figures, name):
    if figures is None or name not in figures:
        return None
    try:
        return int(figures[name])
    except ValueError:
        return None


def duration(seconds):
    minutes, secs = divmod(round(float(seconds)), 60)
    return f"{minutes} min {secs:02d} s" if minutes else f"{secs} s"


def unit_row(folder, unit, equivalence_only):
    # the cells of one unit's row and its failures
    summary = read_figures(folder / unit / "summary.txt") or {}
    run = read_figures(folder / unit / "run.txt")
    check = read_figures(folder / unit / "equivalence.txt")
    failures = []

    layout_result = None
    if not equivalence_only:
        found = verdict(folder / unit / "summary.txt", "layout:")
        code = exit_code(run, "layout_exit")
        if code is None:
            layout_result = "not run"
            failures.append("layout not run")
        elif found is None:
            layout_result = "FAILED"
            failures.append("layout left no summary")
        elif found == "passed" and code == 0:
            layout_result = "passed"
        else:
            layout_result = "FAILED"
            failures.append(f"layout {found}" if found != "passed" else f"layout exit {code}")

    code = exit_code(check, "equivalence_exit")
    if code is None:
        check_result = "not run"
        failures.append("equivalence not run")
    elif code == 0:
        check_result = "proved"
    else:
        check_result = "FAILED"
        failures.append(f"equivalence exit {code}")

    if equivalence_only:
        row = [unit, check_result]
        row += time_and_peak(check, "equivalence")
        return row, failures

    row = [unit, layout_result, check_result]
    for check_name in CHECKS:
        for corner in CORNERS:
            value = summary.get(f"{check_name}_wns_ps {corner}")
            row.append(f"{float(value):+.1f}" if value else "-")
            # the figures must bear out a passing verdict
            if layout_result != "passed":
                continue
            if not value:
                failures.append(f"layout has no {check_name} slack at {corner}")
                row[1] = "FAILED"
            elif float(value) < 0:
                failures.append(f"layout {check_name} slack at {corner}")
                row[1] = "FAILED"
    cells = summary.get("cells")
    row.append(f"{int(cells):,}" if cells else "-")
    row += time_and_peak(run, "layout")
    return row, failures


def time_and_peak(record, step):
    if record and f"{step}_seconds" in record and f"{step}_peak_kb" in record:
        peak = int(record[f"{step}_peak_kb"]) * 1024 / 1e9
        return [duration(record[f"{step}_seconds"]), f"{peak:.2f} GB"]
    return ["-", "-"]


def table(args):
    if args.equivalence_only:
        header = ["unit", "equivalence", "run time", "peak memory"]
        note = "run time and peak memory of the check"
    else:
        header = ["unit", "layout", "equivalence", "setup WC", "setup BC", "hold WC", "hold BC",
                  "cells", "run time", "peak memory"]
        note = "worst slack in ps; run time and peak memory of synthesis and layout"
    rows = []
    failed = []
    for unit in args.units:
        row, failures = unit_row(args.folder, unit, args.equivalence_only)
        rows.append(row)
        failed += [f"{unit} {failure}" for failure in failures]

    widths = [max(len(row[column]) for row in [header] + rows) for column in range(len(header))]
    for row in [header] + rows:
        cells = [row[0].ljust(widths[0])] + [cell.rjust(width)
                                             for cell, width in zip(row[1:], widths[1:])]
        print("  ".join(cells).rstrip())
    print(note)

    if args.gate:
        code = exit_code(read_figures(args.gate), "gate_exit")
        if code == 0:
            print("gate-sim: passed")
        else:
            print("gate-sim: " + ("not run" if code is None else f"FAILED (exit {code})"))
            failed.append("gate-sim " + ("not run" if code is None else "failed"))

    name = "equivalence" if args.equivalence_only else "pnr"
    if failed:
        print(f"{name}: FAILED ({len(failed)} miss{'' if len(failed) == 1 else 'es'})")
        for failure in failed:
            print(f"  {failure}")
        return 1
    count = len(args.units)
    print(f"{name}: passed ({count} unit{'' if count == 1 else 's'})")
    return 0


def flops(args):
    # bits of every store that synthesis kept in registers
    bits = defaultdict(int)
    registers = 0
    for line in args.netlist.read_text().splitlines():
        if register := REGISTER.match(line):
            registers += 1
            if store := STORE_BIT.match(register.group(2)):
                bits[f"{store.group(1)}.{store.group(2)}"] += 1
    if not registers:
        print(f"{args.netlist}: no registers, so no netlist of this design")
        return 1

    over = []
    for store, count in sorted(bits.items()):
        print(f"flop_store {store} {count}")
        if count > FLOP_MAX_BITS:
            over.append(store)
    print(f"flop_stores {len(bits)}")
    print(f"flop_store_bits {sum(bits.values())}")
    print(f"registers {registers}")
    if over:
        print(f"flop stores: FAILED ({len(over)} over {FLOP_MAX_BITS} bits: {', '.join(over)})")
        return 1
    print(f"flop stores: passed (each at most {FLOP_MAX_BITS} bits)")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    layout_command = commands.add_parser("layout", help="slack, routing and DRC of a run")
    layout_command.add_argument("reports", type=Path, help="report folder of the run")
    layout_command.add_argument("logs", type=Path, help="log folder of the run")
    table_command = commands.add_parser("table", help="one row per unit of a run")
    table_command.add_argument("folder", type=Path, help="layout folder with one folder a unit")
    table_command.add_argument("units", nargs="+", help="units of the run")
    table_command.add_argument("--gate", type=Path, help="figures of the gate-level run")
    table_command.add_argument("--equivalence-only", action="store_true",
                               help="judge the equivalence checks alone")
    flops_command = commands.add_parser("flops", help="stores kept in registers")
    flops_command.add_argument("netlist", type=Path, help="synthesized netlist")
    args = parser.parse_args()
    if args.command == "layout":
        return layout(args)
    if args.command == "table":
        return table(args)
    return flops(args)


if __name__ == "__main__":
    sys.exit(main())
