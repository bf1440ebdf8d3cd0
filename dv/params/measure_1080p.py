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
    ("measure_1080p_schedule", "images", 2),
    ("measure_1080p_first_random", "random", 1),
    ("measure_1080p_first_schedule", "schedule", 1),
)

# the runs of make measure-1080p-prior
PRIOR_RUNS = (
    ("measure_1080p_prior_random", "random", 3),
    ("measure_1080p_prior_schedule", "images", 3),
)

LATENCY = re.compile(r"^frame (\d+) latency in line periods: worst (-?[\d.]+) at row (\d+)", re.M)
BACKPRESSURE = re.compile(r"^frame (\d+) backpressure cycles (\d+)", re.M)
VERDICT = re.compile(r"TEST (\w+) (PASSED|FAILED)")
SCHEDULE_MISMATCH = re.compile(r"(\d+) rows complete at a different cycle")
ROW_DONE = re.compile(r"^row done: frame (\d+) row (\d+) cycle (\d+)", re.M)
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


def image_runs(figures, run, logs, frames):
    rows = []
    for image, log in enumerate(logs):
        done = {(int(f), int(r)): int(c) for f, r, c in ROW_DONE.findall(log)}
        frames_done = len({frame for frame, _ in done})
        if frames_done < frames:
            figures.add(f"{run}_image{image}: rows reported", f"{frames_done} of {frames} frames",
                        f"{frames}", False)
        latencies = {int(f): (float(w), int(r)) for f, w, r in LATENCY.findall(log)}
        pressure = {int(f): int(c) for f, c in BACKPRESSURE.findall(log)}
        for frame in sorted(latencies):
            worst, row = latencies[frame]
            figures.note(f"{run}_image{image}: frame {frame} worst row latency",
                         f"{worst:.2f} at row {row}")
        for frame in sorted(pressure):
            figures.add(f"{run}_image{image}: frame {frame} backpressure cycles",
                        str(pressure[frame]), f"{BACKPRESSURE_TARGET}",
                        pressure[frame] == BACKPRESSURE_TARGET)
        verdict = VERDICT.search(log)
        figures.add(f"{run}_image{image}: words and registers",
                    verdict.group(2).lower() if verdict else "no verdict", "passed",
                    bool(verdict) and verdict.group(2) == "PASSED")
        rows.append(done)
    name = f"{run}: rows at the same cycle for two images"
    common = sorted(set(rows[0]) & set(rows[1]))
    differ = [key for key in common if rows[0][key] != rows[1][key]]
    if differ:
        frame, row = differ[0]
        figures.add(name, f"{len(differ)} of {len(common)} rows differ, first frame {frame} row "
                    f"{row} ({rows[0][differ[0]]} against {rows[1][differ[0]]})", "every row", False)
    elif not common or set(rows[0]) != set(rows[1]):
        figures.add(name, f"{len(common)} rows in both images, {len(rows[0])} and {len(rows[1])} "
                    "reported", "every row", False)
    else:
        figures.add(name, f"every row ({len(common)})", "every row", True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", type=Path, help="log folder of dv/run_tests.py")
    parser.add_argument("--prior", action="store_true", help="read the runs with the prior map")
    arguments = parser.parse_args()

    figures = Figures()
    for run, kind, frames in (PRIOR_RUNS if arguments.prior else RUNS):
        if kind == "images":
            logs = []
            for image in range(2):
                path = arguments.logs / f"{run}_image{image}.sim.log"
                try:
                    logs.append(path.read_text(errors="replace"))
                except OSError:
                    figures.add(f"{run}_image{image}", "no log", "", False)
            if len(logs) == 2:
                image_runs(figures, run, logs, frames)
                for image, log in enumerate(logs):
                    ending(figures, f"{run}_image{image}", log)
            continue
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
    target = "measure-1080p-prior" if arguments.prior else "measure-1080p"
    print(f"{target}: " + ("FAILED" if figures.failed else "all figures met"))
    return 1 if figures.failed else 0


if __name__ == "__main__":
    sys.exit(main())
