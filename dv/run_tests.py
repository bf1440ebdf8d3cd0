#!/usr/bin/env python3
"""Build and run the registered tests, in parallel, and print one line each."""

import argparse
import collections
import concurrent.futures
import hashlib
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
PASS_LINE = re.compile(r"^\s*(PASS\b|.*\btest\b.*\bpassed\b)", re.MULTILINE | re.IGNORECASE)
ERROR_LINE = re.compile(r"^(%Error|%Fatal|ERROR:|FATAL:)|Assertion failed", re.MULTILINE)
TOOLS = ("verilator", "sim", "python")
VERILATOR_OPTIONS = [
    "--binary",
    "--timing",
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
]
COVERAGE_OPTIONS = ["--coverage-line"]
# every build compiles the same runtime library, which takes most of a small build
OBJECT_CACHE = ROOT / "dv" / "objcache.py"


@dataclass
class Test:
    name: str
    files: str
    top: str
    tools: list
    origin: str
    seed: int = 1
    timeout: int = 600
    compile_options: list = field(default_factory=list)
    plusargs: list = field(default_factory=list)
    opt_fast: str = ""
    opt_large: str = ""
    build_jobs: int = 0
    sim_files: str = ""
    outlined: bool = False
    build_options: list = field(default_factory=list)


@dataclass
class Result:
    test: Test
    tool: str
    passed: bool
    reason: str
    seconds: float
    ran: bool = True


def parse_list(path):
    tests = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        origin = f"{path.relative_to(ROOT)}:{number}"
        if len(words) < 3:
            raise ValueError(f"{origin}: expected name, file list and top")
        name, files, top = words[:3]
        options = words[3:]
        tools = ["verilator"]
        if options and all(tool in TOOLS for tool in options[0].split(",")):
            tools = options.pop(0).split(",")
        test = Test(name=name, files=files, top=top, tools=tools, origin=origin)
        for word in options:
            if word.startswith("seed="):
                test.seed = int(word[5:])
            elif word.startswith("timeout="):
                test.timeout = int(word[8:])
            elif word.startswith("-G") or word.startswith("+define+"):
                test.compile_options.append(word)
            elif word.startswith("opt_fast="):
                # compiler optimization of the model's hot code, for very large builds
                test.opt_fast = word[len("opt_fast="):]
                test.compile_options += ["-MAKEFLAGS", "OPT_FAST=" + test.opt_fast]
            elif word.startswith("opt_large="):
                test.opt_large = word[len("opt_large="):]
            elif word.startswith("+"):
                test.plusargs.append(word)
            else:
                raise ValueError(f"{origin}: unknown option '{word}'")
        tests.append(test)
    return tests


def write_if_changed(path, text):
    # an unchanged copy keeps its date, so that Verilator and make skip the build
    path.parent.mkdir(parents=True, exist_ok=True)
    if not path.exists() or path.read_text() != text:
        path.write_text(text)


def outline_tasks(text):
    """The source with every task marked not to be inlined, on the line of its header's end."""
    result = []
    position = 0
    for match in re.finditer(r"^\s*task\s+(automatic\s+)?\w+", text, re.MULTILINE):
        if match.start() < position:
            continue
        depth = 0
        index = match.end()
        while index < len(text):
            character = text[index]
            if character == "(":
                depth += 1
            elif character == ")":
                depth -= 1
            elif character == ";" and depth == 0:
                break
            index += 1
        result.append(text[position:index + 1])
        result.append(" /*verilator no_inline_task*/")
        position = index + 1
    result.append(text[position:])
    return "".join(result)


def outline_testbench(top_files, folder):
    """A copy of the top-level testbench whose tasks stay out of line, and its file list.

    Verilator inlines every task into its caller. With every test dispatched from one
    initial block, that made one function of about 650,000 lines, which the compiler did
    not finish. The copy keeps each task a function of its own, so that a helper called
    from many tests is compiled once.
    """
    lines = []
    for line in (ROOT / top_files).read_text().splitlines():
        words = line.split("//", 1)[0].split()
        if words and words[0].startswith("+incdir+dv/"):
            line = "+incdir+" + str(folder / words[0][len("+incdir+"):])
        elif words and words[0].startswith("dv/"):
            line = str(folder / words[0])
        lines.append(line)
    for source in sorted((ROOT / "dv").rglob("*.sv*")):
        relative = source.relative_to(ROOT)
        if relative.suffix in (".sv", ".svh"):
            write_if_changed(folder / relative, outline_tasks(source.read_text()))
    listing = folder / "tb.f"
    write_if_changed(listing, "\n".join(lines) + "\n")
    return str(listing.relative_to(ROOT)) if listing.is_relative_to(ROOT) else str(listing)


def processors():
    """Processors this process may run on, which honours taskset and cgroup masks."""
    try:
        return len(os.sched_getaffinity(0)) or 1
    except (AttributeError, OSError):
        return os.cpu_count() or 1


def move_to_top_build(test, top_files, outlined_files, top_options, build_jobs, timeout_scale):
    """Point a top-level test of the default build at the outlined Verilator build.

    Only a test of the top-level file list without compile options moves, so the
    parameter corners keep their own builds.
    """
    if test.files != top_files or test.compile_options:
        return False
    test.sim_files = test.files
    test.files = outlined_files
    test.compile_options = list(top_options)
    test.build_jobs = build_jobs
    test.timeout *= timeout_scale
    test.outlined = True
    return True


def add_build_options(tests, options, kept_lists=()):
    """Verilator options of every build but the outlined top level, those with opt_fast and
    those of the kept file lists."""
    for test in tests:
        if not test.outlined and not test.opt_fast and test.files not in kept_lists:
            test.build_options = list(options)


def keep_sim_run(tests):
    """Run a test registered for both simulators under Verilator alone, but for a few.

    A reset test keeps its simulator run, and so does the first test of every testbench
    build, because an unknown value after reset or in a RAM enable fails only in the
    four-state simulator.
    """
    builds = set()
    for test in tests:
        if not {"verilator", "sim"} <= set(test.tools):
            continue
        build = (test.files, test.top, tuple(test.compile_options))
        if "reset" in test.name or build not in builds:
            builds.add(build)
            continue
        test.tools = [tool for tool in test.tools if tool != "sim"]


def parse_known(path):
    known = {}
    if path is None or not path.exists():
        return known
    for line in path.read_text().splitlines():
        words = line.split("#", 1)[0].split(None, 1)
        if words:
            known[words[0]] = words[1].strip() if len(words) > 1 else "no reason given"
    return known


def run_command(command, timeout, log_path):
    # the log is written while the command runs, so a long run can be followed and a
    # time-out keeps what was printed
    start = time.monotonic()
    log_path.parent.mkdir(parents=True, exist_ok=True)
    header = " ".join(shlex.quote(word) for word in command) + "\n"
    with open(log_path, "w") as log:
        log.write(header)
        log.flush()
        # a time-out ends the whole process group, because the Verilator and make
        # wrappers otherwise leave their compilers running
        try:
            process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
        except OSError as error:
            log.write(str(error))
            process = None
            code = -1
        if process is not None:
            try:
                code = process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                code = None
    return code, read_log(log_path), time.monotonic() - start


def read_log(log_path, tail=40):
    """The lines of a log that judge() and the reports read, without the command line.

    A planted fault can make a run print an error every cycle until its watchdog, and
    such a log of 600 MB took over 2 GB to hold as one string. Only the first pass line,
    the first error line and the last lines are kept, in their order, and the part
    between the first error and the last lines is not read.
    """
    kept = {}
    last = collections.deque(maxlen=tail)
    passed = False
    with open(log_path, "rb") as log:
        offset = len(log.readline())
        for raw in log:
            line = raw.decode(errors="replace")
            last.append((offset, line))
            if ERROR_LINE.search(line):
                kept[offset] = line
                offset += len(raw)
                size = log.seek(0, os.SEEK_END)
                if size - offset > 65536:
                    last.clear()
                    log.seek(size - 65536)
                    offset = size - 65536 + len(log.readline())
                else:
                    log.seek(offset)
                for raw in log:
                    last.append((offset, raw.decode(errors="replace")))
                    offset += len(raw)
                break
            if not passed and PASS_LINE.search(line):
                passed = True
                kept[offset] = line
            offset += len(raw)
    kept.update(last)
    return "".join(kept[offset] for offset in sorted(kept))


def first_error(output):
    match = ERROR_LINE.search(output)
    if not match:
        return ""
    return output[match.start():].splitlines()[0].strip()


def judge(code, output, timeout):
    if code is None:
        return False, f"time-out after {timeout} s"
    if code < 0:
        return False, f"could not run: {output.strip() or 'killed'}"
    if code != 0:
        return False, first_error(output) or f"exit code {code}"
    error = first_error(output)
    if error:
        return False, error
    if not PASS_LINE.search(output):
        return False, "no pass line"
    return True, ""


class Runner:

    def __init__(self, arguments):
        self.arguments = arguments
        self.build = (ROOT / arguments.build).resolve()
        folder = getattr(arguments, "object_cache", "")
        cache = ROOT / folder if folder else self.build / "objects"
        os.environ["DOF_OBJECT_CACHE"] = str(cache.resolve())
        self.builds = {}
        # top-level builds take 6 to 9 GB each in the C++ compiler
        self.large_builds = threading.BoundedSemaphore(arguments.large_builds)

    def build_key(self, test):
        words = [test.files, test.top] + test.compile_options + test.build_options
        if self.arguments.coverage:
            words += COVERAGE_OPTIONS
        if test.opt_large:
            words.append("opt_large=" + test.opt_large)
        text = "\n".join(words)
        return f"{test.top}-{hashlib.sha1(text.encode()).hexdigest()[:10]}"

    def verilator_build(self, test):
        try:
            if test.opt_fast:
                with self.large_builds:
                    return self.verilator_build_one(test)
            return self.verilator_build_one(test)
        except OSError as error:
            return self.build_key(test), f"build error: {error}"

    def verilator_build_one(self, test):
        key = self.build_key(test)
        folder = self.build / "verilator" / key
        options = test.compile_options + test.build_options
        if test.opt_large:
            options = [word if word != "OPT_FAST=" + test.opt_fast else "OPT_FAST=" + test.opt_large
                       for word in options]
        if self.arguments.coverage:
            options = COVERAGE_OPTIONS + options
        command = (shlex.split(self.arguments.verilator) + VERILATOR_OPTIONS + [
            "-MAKEFLAGS", "OBJCACHE=" + str(OBJECT_CACHE),
            "-j", str(test.build_jobs or self.arguments.build_jobs),
            "-Mdir", str(folder),
            "--top-module", test.top,
            "-o", "simulation",
            "-f", test.files,
        ] + options)
        code, output, _ = run_command(command, self.arguments.build_timeout, folder / "build.log")
        if code is None:
            return key, f"build time-out after {self.arguments.build_timeout} s"
        if code != 0:
            return key, "build error: " + (first_error(output) or f"exit code {code}")
        if test.opt_large:
            return key, self.rebuild_small_files(test, folder)
        return key, ""

    def rebuild_small_files(self, test, folder):
        """Compile every generated file but the largest again at opt_fast, and link."""
        # The largest file holds the testbench's initial blocks as one coroutine, which the
        # compiler optimizes for most of an hour and which runs little, so it keeps opt_large.
        sources = sorted(folder.glob(f"V{test.top}*.cpp"), key=lambda path: path.stat().st_size)
        marker = folder / f"opt_fast{test.opt_fast}.done"
        if not sources:
            return "build error: no generated sources"
        if marker.exists() and all(marker.stat().st_mtime >= path.stat().st_mtime
                                   for path in folder.glob("*.o")):
            return ""
        for source in sources[:-1]:
            source.with_suffix(".o").unlink(missing_ok=True)
        (folder / "simulation").unlink(missing_ok=True)
        # the precompiled header holds the first flags, so these files go without it
        command = ["make", "-C", str(folder), "-f", f"V{test.top}.mk",
                   "-j", str(self.arguments.build_jobs), "OPT_FAST=" + test.opt_fast,
                   "VK_PCH_I_FAST="]
        code, output, _ = run_command(command, self.arguments.build_timeout,
                                      folder / "build_opt_fast.log")
        if code != 0:
            return "build error: " + (first_error(output) or f"exit code {code}")
        marker.touch()
        return ""

    def coverage_data(self, test):
        folder = self.build / "coverage"
        folder.mkdir(parents=True, exist_ok=True)
        return folder / f"{test.name}.dat"

    def run_verilator(self, test):
        error = self.builds.get(self.build_key(test), "not built")
        if error:
            return False, error, 0.0
        binary = self.build / "verilator" / self.build_key(test) / "simulation"
        command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{test.seed}"]
        if self.arguments.coverage:
            data = self.coverage_data(test)
            data.unlink(missing_ok=True)
            command.append(f"+verilator+coverage+file+{data}")
        command += test.plusargs
        log = self.build / "logs" / f"{test.name}.verilator.log"
        code, output, seconds = run_command(command, test.timeout, log)
        passed, reason = judge(code, output, test.timeout)
        # only a passing run leaves its data, which make coverage then takes as it is
        if self.arguments.coverage and not passed:
            self.coverage_data(test).unlink(missing_ok=True)
        return passed, reason, seconds

    def run_sim(self, test):
        template = self.arguments.sim_command
        if not template:
            return False, "no simulator command given", 0.0
        words = []
        for word in shlex.split(template):
            if word == "{options}":
                words += test.compile_options
            elif word == "{plusargs}":
                words += test.plusargs
            else:
                words.append(word.format(files=test.sim_files or test.files, top=test.top,
                                         seed=test.seed))
        log = self.build / "logs" / f"{test.name}.sim.log"
        code, output, seconds = run_command(words, test.timeout, log)
        passed, reason = judge(code, output, test.timeout)
        return passed, reason, seconds

    def run_python(self, test):
        # the file column names the script, the plusargs column its arguments
        command = [sys.executable, test.files] + [word[1:] for word in test.plusargs]
        log = self.build / "logs" / f"{test.name}.python.log"
        code, output, seconds = run_command(command, test.timeout, log)
        if code is None:
            return False, f"time-out after {test.timeout} s", seconds
        if code != 0:
            lines = output.strip().splitlines()
            return False, f"exit code {code}: {lines[-1] if lines else ''}", seconds
        return True, "", seconds

    def run_one(self, test, tool):
        if not (ROOT / test.files).exists():
            return Result(test, tool, False, f"missing file {test.files}", 0.0, False)
        # a full disk fails the run rather than the runner
        try:
            if tool == "verilator":
                passed, reason, seconds = self.run_verilator(test)
            elif tool == "python":
                passed, reason, seconds = self.run_python(test)
            else:
                passed, reason, seconds = self.run_sim(test)
        except OSError as error:
            return Result(test, tool, False, f"could not run: {error}", 0.0, False)
        ran = not re.match(r"(build |time-out|could not run|not built|no simulator)", reason)
        return Result(test, tool, passed, reason, seconds, ran)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("lists", nargs="*", type=Path, help="tests.list files")
    parser.add_argument("--jobs", type=int, default=processors())
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--build", default="build/tests")
    parser.add_argument("--known", type=Path, default=ROOT / "dv" / "known_issues.txt")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--sim-command", default="")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--large-builds", type=int, default=2,
                        help="builds with opt_fast (the top-level testbench) at once")
    parser.add_argument("--build-timeout", type=int, default=900)
    parser.add_argument("--object-cache", default="",
                        help="folder of the runtime library's objects, shared by the builds")
    parser.add_argument("--coverage", action="store_true",
                        help="build for line and branch coverage and keep each run's data")
    parser.add_argument("--plusarg", action="append", default=[],
                        help="plusarg added to every simulation run, such as +cases=DIR")
    parser.add_argument("--top-build", action="store_true",
                        help="run the top-level Verilator tests of the default build on the "
                             "outlined build that make coverage uses")
    parser.add_argument("--single-simulator", action="store_true",
                        help="run a test registered for both simulators under Verilator, "
                             "but for reset tests and the first test of each build")
    parser.add_argument("--top-files", default="dv/tb/tb.f",
                        help="file list of the top-level testbench")
    parser.add_argument("--top-options", default="",
                        help="Verilator options of the outlined top-level build")
    parser.add_argument("--top-build-jobs", type=int, default=2)
    parser.add_argument("--top-timeout-scale", type=int, default=2,
                        help="factor on the time-out of a top-level test under Verilator")
    parser.add_argument("--unit-options", default="",
                        help="Verilator options of every build but the outlined top level")
    parser.add_argument("--unit-options-except", default="",
                        help="file lists whose builds do not take --unit-options")
    arguments = parser.parse_args()

    tests = []
    try:
        if not arguments.lists:
            raise ValueError("no tests.list given")
        for path in arguments.lists:
            tests += parse_list(path.resolve())
    except (OSError, ValueError) as error:
        print(f"FAIL  test lists: {error}")
        print("0 passed, 1 failed")
        return 1
    names = [test.name for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if arguments.only:
        tests = [test for test in tests if re.search(arguments.only, test.name)]
    for test in tests:
        if "python" not in test.tools:
            test.plusargs += arguments.plusarg
    if arguments.single_simulator:
        keep_sim_run(tests)
    known = parse_known(arguments.known)
    runner = Runner(arguments)

    # top-level tests of the default build, outlined as for make coverage
    movable = [test for test in tests if "verilator" in test.tools
               and test.files == arguments.top_files and not test.compile_options]
    if arguments.top_build and movable:
        outlined = outline_testbench(arguments.top_files, runner.build / "outlined")
        for test in movable:
            move_to_top_build(test, arguments.top_files, outlined,
                              shlex.split(arguments.top_options), arguments.top_build_jobs,
                              arguments.top_timeout_scale)
    add_build_options(tests, shlex.split(arguments.unit_options),
                      arguments.unit_options_except.split())
    top_keys = {runner.build_key(test) for test in tests if test.outlined}

    # builds, one per file list, top and compile options, the top level first
    needed = {}
    for test in sorted(tests, key=lambda test: runner.build_key(test) not in top_keys):
        if "verilator" in test.tools and (ROOT / test.files).exists():
            needed.setdefault(runner.build_key(test), test)

    def timed_build(test):
        start = time.monotonic()
        key, error = runner.verilator_build(test)
        return key, error, time.monotonic() - start

    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        for key, error, seconds in pool.map(timed_build, needed.values()):
            runner.builds[key] = error
            if not error:
                print(f"built {key} in {seconds:.0f} s")
                sys.stdout.flush()

    # runs
    passed = failed = known_failures = 0
    # the longest time-outs mark the longest runs, which start first so that none of them
    # is left to run alone at the end
    jobs = [(test, tool) for test in tests for tool in test.tools]
    jobs.sort(key=lambda job: -job[0].timeout)
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(runner.run_one, test, tool) for test, tool in jobs]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            label = f"{result.test.name} [{result.tool}]"
            reason = known.get(f"{result.test.name}:{result.tool}", known.get(result.test.name))
            if result.passed and reason:
                passed += 1
                print(f"PASS  {label}  {result.seconds:.1f} s, listed as a known issue: {reason}")
            elif result.passed:
                passed += 1
                print(f"PASS  {label}  {result.seconds:.1f} s")
            elif reason and result.ran:
                known_failures += 1
                print(f"KNOWN {label}  {result.reason}  (known issue: {reason})")
            else:
                failed += 1
                print(f"FAIL  {label}  {result.reason}  ({result.test.origin})")
            sys.stdout.flush()

    for name in duplicates:
        failed += 1
        print(f"FAIL  {name}  registered more than once")
    if not jobs:
        failed += 1
        print("FAIL  no test selected")
    if known_failures:
        print(f"{known_failures} known failures, not counted as failed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
