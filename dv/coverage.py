#!/usr/bin/env python3
"""Line and branch coverage of rtl/ by the top-level tests that pass."""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import re
import shlex
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
COVERAGE_OPTIONS = ["--coverage-line"]


def build_key(test):
    text = "\n".join([test.files, test.top] + test.compile_options + COVERAGE_OPTIONS)
    return f"{test.top}-{hashlib.sha1(text.encode()).hexdigest()[:10]}"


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
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


class Coverage:

    def __init__(self, arguments):
        self.arguments = arguments
        self.build = (ROOT / arguments.build).resolve()

    def build_folder(self, test):
        return self.build / "verilator" / build_key(test)

    def compile(self, test):
        folder = self.build_folder(test)
        command = (["verilator"] + run_tests.VERILATOR_OPTIONS + COVERAGE_OPTIONS + [
            "-j", str(self.arguments.jobs),
            "-Mdir", str(folder),
            "--top-module", test.top,
            "-o", "simulation",
            "-f", test.files,
        ] + test.compile_options)
        code, output, _ = run_tests.run_command(command, self.arguments.build_timeout,
                                                folder / "build.log")
        if code is None:
            return f"build time-out after {self.arguments.build_timeout} s"
        if code != 0:
            return "build error: " + (run_tests.first_error(output) or f"exit code {code}")
        return ""

    def run(self, test):
        data = self.build / "data" / f"{test.name}.dat"
        data.parent.mkdir(parents=True, exist_ok=True)
        data.unlink(missing_ok=True)
        command = [
            str(self.build_folder(test) / "simulation"), "+verilator+rand+reset+2",
            f"+verilator+seed+{test.seed}", f"+verilator+coverage+file+{data}"
        ] + test.plusargs
        timeout = test.timeout * self.arguments.timeout_scale
        code, output, seconds = run_tests.run_command(command, timeout,
                                                      self.build / "logs" / f"{test.name}.log")
        passed, reason = run_tests.judge(code, output, timeout)
        if passed and not data.exists():
            passed, reason = False, "no coverage data written"
        return test, passed, reason, seconds, data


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
    for unit, figures in sorted(units.items()):
        total = [a + b for a, b in zip(total, figures)]
        print(f"{unit:10} {figures[0]:>7}/{figures[1]:<7} {percent(figures[0], figures[1])} "
              f"{figures[2]:>7}/{figures[3]:<7} {percent(figures[2], figures[3])}")
    print(f"{'rtl':10} {total[0]:>7}/{total[1]:<7} {percent(total[0], total[1])} "
          f"{total[2]:>7}/{total[3]:<7} {percent(total[2], total[3])}")
    for pattern, reason in exclusions:
        files = sorted(source for source in excluded[reason] if fnmatch.fnmatch(source, pattern))
        print(f"excluded {pattern} ({len(files)} files): {reason}")
    for region, reason in regions:
        print(f"excluded {region}: {reason}")
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", type=Path, default=ROOT / "dv" / "tb" / "tests.list")
    parser.add_argument("--known", type=Path, default=ROOT / "dv" / "known_issues.txt")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv" / "coverage_exclusions.txt")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--timeout-scale", type=int, default=2)
    arguments = parser.parse_args()

    try:
        tests = run_tests.parse_list(arguments.list.resolve())
        known = run_tests.parse_known(arguments.known)
        exclusions = parse_exclusions(arguments.exclusions)
        regions = source_exclusions()
    except (OSError, ValueError) as error:
        print(f"FAIL  coverage inputs: {error}")
        return 1
    tests = [test for test in tests if "verilator" in test.tools and test.name not in known]
    skipped = sorted(name for name in known if name.startswith("top_"))
    print(f"{len(tests)} tests, {len(skipped)} left out as known issues")
    if not tests:
        print("FAIL  no test selected")
        return 1

    coverage = Coverage(arguments)
    builds = {}
    for test in tests:
        builds.setdefault(build_key(test), test)
    failed = 0
    for key, test in builds.items():
        error = coverage.compile(test)
        if error:
            print(f"FAIL  build {key}: {error}")
            return 1

    data = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        for test, passed, reason, seconds, path in pool.map(coverage.run, tests):
            if passed:
                data.append(path)
                print(f"PASS  {test.name}  {seconds:.1f} s")
            else:
                failed += 1
                print(f"FAIL  {test.name}  {reason}")

    if not data:
        print("FAIL  no test passed, nothing to merge")
        return 1
    merged = coverage.build / "merged.dat"
    info = coverage.build / "merged.info"
    command = ["verilator_coverage", "--write", str(merged), "--write-info", str(info)]
    command += [str(path) for path in data]
    completed = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if completed.returncode != 0 or not info.exists():
        print("FAIL  merge: " + " ".join(shlex.quote(word) for word in command))
        print(completed.stdout + completed.stderr)
        return 1

    total = report(read_info(info), exclusions, regions)
    if total[1] == 0:
        print("FAIL  no line of rtl/ in the coverage data")
        return 1
    print(f"{len(data)} tests merged, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
