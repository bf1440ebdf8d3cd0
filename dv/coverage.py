#!/usr/bin/env python3
"""Line and branch coverage of rtl/ by the unit tests and the top-level tests that pass."""

import argparse
import concurrent.futures
import fnmatch
import re
import shlex
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT


def parse_exclusions(path):
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        words = line.split("#", 1)[0].split(None, 1)
        if not words:
            continue
        if len(words) < 2:
            raise ValueError(f"{path.name}:{number}: an exclusion needs a reason")
        exclusions.append((words[0], words[1].strip()))
    return exclusions


def split_exclusions(exclusions):
    """File patterns of rtl/, and cover points of the test plan that are not hit."""
    files = [(pattern, why) for pattern, why in exclusions if not pattern.startswith("cp_")]
    points = {pattern: why for pattern, why in exclusions if pattern.startswith("cp_")}
    return files, points


def plan_points(path):
    """Cover point names of the test plan's table, the rows that start with cp_."""
    return re.findall(r"^\s*\* - (cp_\w+)\s*$", path.read_text(), re.MULTILINE)


def read_cover(log):
    """Counts of the testbench's cover bins in one run's log, or None without any."""
    counts = {}
    for match in re.finditer(r"^cover (cp_\S+)\s+(\d+)\s*$", log.read_text(errors="replace"),
                             re.MULTILINE):
        counts[match.group(1)] = int(match.group(2))
    return counts or None


def cover_report(runs, points, waived):
    """Hits of every bin over the top-level runs; True when every plan point is hit or waived."""
    totals = defaultdict(int)
    tests = defaultdict(int)
    for counts in runs.values():
        for name, count in counts.items():
            totals[name] += count
            tests[name] += 1 if count else 0
    print(f"{'cover bin':48} {'count':>10} {'tests':>6}")
    for name in sorted(totals):
        print(f"{name:48} {totals[name]:>10} {tests[name]:>6}")
    passed = True
    for point in points:
        bins = [name for name in totals if name == point or name.startswith(point + ".")]
        if not bins and point not in waived:
            print(f"FAIL  cover point {point} is not counted by the testbench")
            passed = False
        for name in bins:
            if totals[name] == 0 and name not in waived and point not in waived:
                print(f"FAIL  cover bin {name} is not hit")
                passed = False
    for name, reason in sorted(waived.items()):
        state = "hit" if totals.get(name) else "not hit"
        print(f"excluded {name} ({state}): {reason}")
    for name in sorted(totals):
        point = name.split(".", 1)[0]
        if point not in points:
            print(f"FAIL  cover bin {name} belongs to no cover point of the test plan")
            passed = False
    return passed


def source_exclusions():
    """Regions between coverage_off and coverage_on in rtl/, each with the reason on its first line."""
    regions = []
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        start = None
        for number, line in enumerate(path.read_text().splitlines(), start=1):
            if "coverage_off" in line:
                reason = line.split("//", 1)[1].strip() if "//" in line else ""
                if not reason:
                    raise ValueError(f"{path.relative_to(ROOT)}:{number}: coverage_off without a reason")
                start = (number, reason)
            elif "coverage_on" in line and start:
                regions.append((f"{path.relative_to(ROOT)}:{start[0]}-{number}", start[1]))
                start = None
        if start:
            raise ValueError(f"{path.relative_to(ROOT)}:{start[0]}: coverage_off without coverage_on")
    return regions


def unit_of(path):
    name = Path(path).stem
    if path.startswith("rtl/common/"):
        return "common"
    if path.startswith("rtl/macros/"):
        return "macros"
    match = re.match(r"dof_([a-z]+)", name)
    return match.group(1) if match else name


def read_info(path):
    """Lines and branches of each source, as {file: (lines, branches)} of hit counts."""
    sources = {}
    current = None
    for line in path.read_text().splitlines():
        if line.startswith("SF:"):
            source = Path(line[3:])
            if source.is_absolute() and source.resolve().is_relative_to(ROOT):
                source = source.resolve().relative_to(ROOT)
            current = sources.setdefault(str(source), ({}, {}))
        elif line.startswith("DA:") and current is not None:
            number, count = line[3:].split(",")[:2]
            lines = current[0]
            lines[int(number)] = max(lines.get(int(number), 0), int(count))
        elif line.startswith("BRDA:") and current is not None:
            number, block, branch, count = line[5:].split(",")
            key = (int(number), block, branch)
            hits = 0 if count == "-" else int(count)
            current[1][key] = max(current[1].get(key, 0), hits)
    return sources


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report(sources, exclusions, regions):
    units = defaultdict(lambda: [0, 0, 0, 0])
    excluded = defaultdict(set)
    for source, (lines, branches) in sorted(sources.items()):
        if not source.startswith("rtl/"):
            continue
        reason = next((why for pattern, why in exclusions if fnmatch.fnmatch(source, pattern)), None)
        if reason:
            excluded[reason].add(source)
            continue
        figures = units[unit_of(source)]
        figures[0] += sum(1 for count in lines.values() if count)
        figures[1] += len(lines)
        figures[2] += sum(1 for count in branches.values() if count)
        figures[3] += len(branches)

    print(f"{'unit':10} {'lines':>15} {'':>6} {'branches':>15} {'':>6}")
    total = [0, 0, 0, 0]
    rows = sorted(units.items()) + [("rtl", None)]
    for unit, figures in rows:
        if figures is None:
            figures = total
        else:
            total = [a + b for a, b in zip(total, figures)]
        print(f"{unit:10} {figures[0]:>7}/{figures[1]:<7} {percent(figures[0], figures[1]):5.1f}% "
              f"{figures[2]:>7}/{figures[3]:<7} {percent(figures[2], figures[3]):5.1f}%")
    for pattern, reason in exclusions:
        files = sorted(source for source in excluded[reason] if fnmatch.fnmatch(source, pattern))
        print(f"excluded {pattern} ({len(files)} files): {reason}")
    for region, reason in regions:
        print(f"excluded {region}: {reason}")
    return total


def select(tests, top_files, known):
    """Every Verilator test, and every top-level test of the default build, known issues left out.

    Each entry also tells whether make test ran the test under Verilator, so that its data
    can be taken from that run.
    """
    chosen, left_out = [], []
    for test in tests:
        top_level = test.files == top_files and not test.compile_options
        if not top_level and test.files == top_files:
            continue
        if not top_level and "verilator" not in test.tools:
            continue
        if f"{test.name}:verilator" in known or test.name in known:
            left_out.append(test.name)
            continue
        in_test = "verilator" in test.tools
        test.tools = ["verilator"]
        chosen.append((test, top_level, in_test))
    return chosen, left_out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("lists", nargs="+", type=Path, help="tests.list files")
    parser.add_argument("--top-files", default="dv/tb/tb.f",
                        help="file list of the top-level testbench, whose tests without compile "
                             "options run under Verilator whatever their simulator")
    parser.add_argument("--plan", type=Path, default=ROOT / "doc" / "test_plan.rst")
    parser.add_argument("--top-options", default="",
                        help="Verilator options of the top-level build")
    parser.add_argument("--unit-options", default="",
                        help="Verilator options of every other build, as in make test")
    parser.add_argument("--unit-options-except", default="",
                        help="file lists whose builds do not take --unit-options")
    parser.add_argument("--known", type=Path, default=ROOT / "dv" / "known_issues.txt")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv" / "coverage_exclusions.txt")
    parser.add_argument("--build", default="build/tests")
    parser.add_argument("--jobs", type=int, default=run_tests.processors())
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--top-build-jobs", type=int, default=2)
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--timeout-scale", type=int, default=2)
    parser.add_argument("--top-build-only", action="store_true",
                        help="build the top-level testbench and stop")
    parser.add_argument("--limit", type=float, default=90.0,
                        help="least percentage of lines and of branches of rtl/")
    arguments = parser.parse_args()

    try:
        tests = []
        for path in arguments.lists:
            tests += run_tests.parse_list(path.resolve())
        known = run_tests.parse_known(arguments.known)
        exclusions, waived = split_exclusions(parse_exclusions(arguments.exclusions))
        regions = source_exclusions()
        points = plan_points(arguments.plan)
    except (OSError, ValueError) as error:
        print(f"FAIL  coverage inputs: {error}")
        return 1
    if not points:
        print(f"FAIL  no cover point found in {arguments.plan}")
        return 1
    chosen, left_out = select(tests, arguments.top_files, known)
    top_count = sum(1 for _, top_level, _ in chosen if top_level)
    print(f"{len(chosen)} tests ({top_count} top-level), {len(left_out)} left out as known issues")
    if top_count == 0 or top_count == len(chosen):
        print("FAIL  the unit or the top-level tests are missing")
        return 1

    # the top-level build is the longest, so it starts first with its own jobs
    settings = argparse.Namespace(build=arguments.build, verilator="verilator", coverage=True,
                                  build_jobs=arguments.build_jobs, large_builds=1,
                                  build_timeout=arguments.build_timeout)
    runner = run_tests.Runner(settings)
    top_options = shlex.split(arguments.top_options)
    top_files = run_tests.outline_testbench(arguments.top_files, runner.build / "outlined")
    for test, top_level, _ in chosen:
        if top_level:
            run_tests.move_to_top_build(test, arguments.top_files, top_files, top_options,
                                        arguments.top_build_jobs, arguments.timeout_scale)
        else:
            test.timeout *= arguments.timeout_scale
    run_tests.add_build_options([test for test, _, _ in chosen], shlex.split(arguments.unit_options),
                                arguments.unit_options_except.split())
    needed = {}
    for test, top_level, _ in sorted(chosen, key=lambda item: not item[1]):
        if top_level or not arguments.top_build_only:
            needed.setdefault(runner.build_key(test), test)
    top_keys = {runner.build_key(test) for test, top_level, _ in chosen if top_level}

    def timed_build(test):
        start = time.monotonic()
        key, error = runner.verilator_build(test)
        return key, error, time.monotonic() - start

    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        for key, error, seconds in pool.map(timed_build, needed.values()):
            runner.builds[key] = error
            if error:
                print(f"FAIL  build {key}: {error}")
            elif key in top_keys:
                print(f"built {key} in {seconds:.0f} s")
            sys.stdout.flush()
    if arguments.top_build_only:
        error = next(iter(runner.builds.values()))
        print(f"coverage build {next(iter(runner.builds))}: {error or 'built'}")
        return 1 if error else 0

    # A run of make test whose data is newer than its build has passed, because a failed
    # run leaves no data. A top-level run also needs the cover counts of its log.
    failed = 0
    data = []
    cover_runs = {}
    to_run = []
    for test, top_level, in_test in chosen:
        path = runner.coverage_data(test)
        binary = runner.build / "verilator" / runner.build_key(test) / "simulation"
        log = runner.build / "logs" / f"{test.name}.verilator.log"
        counts = read_cover(log) if top_level and in_test and log.exists() else None
        if (in_test and not runner.builds.get(runner.build_key(test)) and path.exists()
                and binary.exists() and path.stat().st_mtime > binary.stat().st_mtime
                and (counts is not None or not top_level)):
            data.append(path)
            if top_level:
                cover_runs[test.name] = counts
        else:
            to_run.append(test)
    print(f"{len(data)} runs taken from make test "
          f"({len(cover_runs)} top-level), {len(to_run)} to run")
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(runner.run_one, test, "verilator") for test in to_run]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            path = runner.coverage_data(result.test)
            if result.passed and not path.exists():
                result.passed, result.reason = False, "no coverage data written"
            if result.passed and result.test.files == top_files:
                log = runner.build / "logs" / f"{result.test.name}.verilator.log"
                counts = read_cover(log)
                if counts is None:
                    result.passed, result.reason = False, "no cover counts in the log"
                else:
                    cover_runs[result.test.name] = counts
            if result.passed:
                data.append(path)
                print(f"PASS  {result.test.name}  {result.seconds:.1f} s")
            else:
                failed += 1
                print(f"FAIL  {result.test.name}  {result.reason}  ({result.test.origin})")
            sys.stdout.flush()

    if not data:
        print("FAIL  no test passed, nothing to merge")
        return 1
    merged = runner.build / "coverage_merged.dat"
    info = runner.build / "coverage_merged.info"
    info.unlink(missing_ok=True)
    command = ["verilator_coverage", "--write", str(merged), "--write-info", str(info)]
    command += [str(path) for path in sorted(data)]
    completed = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if completed.returncode != 0 or not info.exists():
        print("FAIL  merge: " + " ".join(shlex.quote(word) for word in command))
        print(completed.stdout + completed.stderr)
        return 1

    total = report(read_info(info), exclusions, regions)
    lines, branches = percent(total[0], total[1]), percent(total[2], total[3])
    status = 1 if failed else 0
    print(f"cover points of {len(cover_runs)} top-level runs")
    if not cover_report(cover_runs, points, waived):
        status = 1
    if total[1] == 0 or total[3] == 0:
        print("FAIL  no line or no branch of rtl/ in the coverage data")
        status = 1
    elif lines < arguments.limit or branches < arguments.limit:
        print(f"FAIL  coverage of rtl/ is {lines:.1f} % of lines and {branches:.1f} % of branches, "
              f"below {arguments.limit:.0f} %")
        status = 1
    print(f"coverage: {len(data)} tests merged, {failed} failed, "
          f"{lines:.1f} % of lines, {branches:.1f} % of branches")
    return status


if __name__ == "__main__":
    sys.exit(main())
