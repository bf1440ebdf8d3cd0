#!/usr/bin/env python3
"""Read the 1920x1080 runs and check their figures against the targets."""

import argparse
import re
import sys
from pathlib import Path

LATENCY_TARGET = 96.0
BACKPRESSURE_TARGET = 0

# log name, kind, frames per pass
RUNS = (
    ("measure_1080p_random", "random", 3),
    ("measure_1080p_schedule", "schedule", 2),
    ("measure_1080p_first_random", "random", 1),
    ("measure_1080p_first_schedule", "schedule", 1),
)

LATENCY = re.compile(r"^frame (\d+) latency in line periods: worst (-?[\d.]+) at row (\d+)", re.M)
BACKPRESSURE = re.compile(r"^frame (\d+) backpressure cycles (\d+)", re.M)
VERDICT = re.compile(r"TEST (\w+) (PASSED|FAILED)")
SCHEDULE_MISMATCH = re.compile(r"(\d+) rows complete at a different cycle")
CYCLES = re.compile(r"^cycles (\d+), stream beats", re.M)
ERROR = re.compile(r"^ERROR: [^:]*:\d+: (.*)\n\s+Time: (\d+)", re.M)


class Figures:

    def __init__(self):
        self.rows = []
        self.failed = False

    def add(self, name, value, target, passed):
        self.failed |= not passed
        self.rows.append((name, value, target, "met" if passed else "NOT MET"))

    def note(self, name, value):
        self.rows.append((name, value, "", ""))

    def print(self):
        width = max(len(row[0]) for row in self.rows)
        for name, value, target, state in self.rows:
            print(f"{name:<{width}}  {value:<34}  {target:<10}  {state}".rstrip())


def ending(figures, run, log):
    cycles = CYCLES.search(log)
    error = ERROR.search(log)
    if error:
        # the testbench clock has a period of two time units
        figures.note(f"{run}: stopped", f"cycle {int(error.group(2)) // 2}: {error.group(1)}")
    elif cycles:
        figures.note(f"{run}: simulated cycles", cycles.group(1))
    else:
        figures.note(f"{run}: ended", "without a summary (time-out or crash)")


def random_run(figures, run, log, frames):
    latencies = [(int(f), float(w), int(r)) for f, w, r in LATENCY.findall(log)]
    pressure = [(int(f), int(c)) for f, c in BACKPRESSURE.findall(log)]
    verdict = VERDICT.search(log)
    if len(latencies) < frames:
        figures.add(f"{run}: row latency", f"{len(latencies)} of {frames} frames reported",
                    f"<= {LATENCY_TARGET:g}", False)
    else:
        frame, worst, row = max(latencies, key=lambda item: item[1])
        figures.add(f"{run}: worst row latency, line periods",
                    f"{worst:.2f} (frame {frame} row {row})", f"<= {LATENCY_TARGET:g}",
                    worst <= LATENCY_TARGET)
    if len(pressure) < frames:
        figures.add(f"{run}: backpressure", f"{len(pressure)} of {frames} frames reported",
                    f"{BACKPRESSURE_TARGET}", False)
    else:
        total = sum(count for _, count in pressure)
        figures.add(f"{run}: backpressure cycles", f"{total} over {len(pressure)} frames",
                    f"{BACKPRESSURE_TARGET}", total == BACKPRESSURE_TARGET)
    figures.add(f"{run}: words, pyramids, registers",
                verdict.group(2).lower() if verdict else "no verdict", "passed",
                bool(verdict) and verdict.group(2) == "PASSED")


def schedule_run(figures, run, log, frames):
    reported = len(LATENCY.findall(log))
    mismatch = SCHEDULE_MISMATCH.search(log)
    verdict = VERDICT.search(log)
    name = f"{run}: rows at the same cycle for two images"
    if reported < 2 * frames:
        figures.add(name, f"{reported} of {2 * frames} frames ended", "every row", False)
    elif mismatch:
        figures.add(name, f"{mismatch.group(1)} rows differ", "every row", False)
    else:
        figures.add(name, "every row", "every row", True)
    figures.add(f"{run}: words and registers",
                verdict.group(2).lower() if verdict else "no verdict", "passed",
                bool(verdict) and verdict.group(2) == "PASSED")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", type=Path, help="log folder of dv/run_tests.py")
    arguments = parser.parse_args()

    figures = Figures()
    for run, kind, frames in RUNS:
        path = arguments.logs / f"{run}.sim.log"
        try:
            log = path.read_text(errors="replace")
        except OSError:
            figures.add(f"{run}", "no log", "", False)
            continue
        if kind == "random":
            random_run(figures, run, log, frames)
        else:
            schedule_run(figures, run, log, frames)
        ending(figures, run, log)

    figures.print()
    print("measure-1080p: " + ("FAILED" if figures.failed else "all figures met"))
    return 1 if figures.failed else 0


if __name__ == "__main__":
    sys.exit(main())
