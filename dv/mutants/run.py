#!/usr/bin/env python3
"""Plant each mutant of the table in a copy of the RTL and run its test."""

import argparse
import concurrent.futures
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw import ROOT, TABLE, read_table  # noqa: E402

PROOFS = ROOT / "dv" / "mutants" / "equivalence"
RESULT_LINE = re.compile(r"^(PASS|FAIL|KNOWN)\s+(\S+) \[(\w+)\]\s*(.*)$", re.MULTILINE)
SETTLED = {"equivalent", "waived"}


def known_issues(path):
    """Mutants listed as mutant_<id> in the known-issues file, with their reasons."""
    known = {}
    if path.exists():
        for text in path.read_text().splitlines():
            words = text.split("#", 1)[0].split(None, 1)
            if words and words[0].startswith("mutant_"):
                known[words[0][len("mutant_"):]] = words[1].strip() if len(words) > 1 else ""
    return known


def find_test(name):
    """The tests.list line that registers a test, as its path and words."""
    for path in sorted(ROOT.glob("dv/*/tests.list")):
        for text in path.read_text().splitlines():
            words = text.split("#", 1)[0].split()
            if words and words[0] == name:
                return path, words
    return None, None


def flatten(list_path, folder, seen=None):
    """Expand a file list, pointing every rtl/ path into the copy."""
    seen = seen or set()
    if list_path in seen:
        return []
    seen.add(list_path)
    out = []
    for text in (ROOT / list_path).read_text().splitlines():
        words = text.split("//", 1)[0].split()
        index = 0
        while index < len(words):
            word = words[index]
            if word in ("-f", "-F") and index + 1 < len(words):
                out += flatten(words[index + 1], folder, seen)
                index += 2
                continue
            if word.startswith("rtl/"):
                word = f"{folder}/{word}"
            elif word.startswith("+incdir+rtl/"):
                word = f"+incdir+{folder}/{word[len('+incdir+'):]}"
            out.append(word)
            index += 1
    return out


def plant(row, folder):
    """Replace the row's line in the copy; the line is found by its text.

    A second copy of the mutated file, its module renamed with _mutant, lets an
    equivalence proof read the design and the mutant side by side.
    """
    path = folder / "rtl" / Path(row["file"]).relative_to("rtl")
    lines = path.read_text().split("\n")
    wanted = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return "line gone"
    index = min(matches, key=lambda number: (abs(number - wanted), number))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    renamed = re.sub(rf"^module {path.stem}\b", f"module {path.stem}_mutant",
                     "\n".join(lines), count=1, flags=re.MULTILINE)
    (folder / f"{path.stem}_mutant.sv").write_text(renamed)
    return ""


def prepare(label, row, test_words, list_path, arguments):
    """A copy of rtl/ with the fault in it, and a one-line test list that uses it."""
    folder = arguments.build / label
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    if row:
        problem = plant(row, folder)
        if problem:
            return None, problem
    if test_words is None:
        return None, ""
    relative = folder.relative_to(ROOT)
    name, files, top = test_words[:3]
    options = test_words[3:]
    if options and all(tool in ("verilator", "sim") for tool in options[0].split(",")):
        options = options[1:]
    file_list = folder / "files.f"
    file_list.write_text("\n".join(flatten(files, relative)) + "\n")
    tests = folder / "tests.list"
    origin = list_path.relative_to(ROOT)
    tests.write_text(f"# {name} from {origin}, files from {relative}/rtl\n"
                     + " ".join([name, str(file_list.relative_to(ROOT)), top, arguments.tool]
                                + options) + "\n")
    return tests, ""


def run_test(label, tests, name, arguments):
    folder = arguments.build / label
    command = [sys.executable, str(ROOT / "dv" / "run_tests.py"), str(tests),
               "--only", f"^{re.escape(name)}$", "--jobs", "1",
               "--build-jobs", str(arguments.build_jobs),
               "--build", str((folder / "run").relative_to(ROOT)),
               "--known", str(folder / "no_known_issues"),
               "--sim-command", arguments.sim_command]
    completed = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace")
    (folder / "run.log").write_text(completed.stdout)
    # each copy is built for one run, and its objects take about 150 MB
    objects = folder / "run" / "verilator"
    for log in objects.glob("*/build*.log"):
        shutil.copy(log, folder / log.name)
    shutil.rmtree(objects, ignore_errors=True)
    match = RESULT_LINE.search(completed.stdout)
    if not match:
        return "error", "no result line from the test runner"
    status, reason = match.group(1), match.group(4).strip()
    if status == "PASS":
        return "survived", ""
    reason = re.sub(r"\s+\(\S+:\d+\)$", "", reason)
    if reason.startswith("build error"):
        return "no build", reason
    if reason.startswith(("build time-out", "time-out", "could not run", "not built",
                          "missing file list", "no simulator")):
        return "error", reason
    return "killed", reason


def prove(row, arguments):
    """Run the row's equivalence proof on the design and the planted copy."""
    script = PROOFS / f"{row['id']}.sby"
    if not script.exists():
        return "error", f"no proof {script.relative_to(ROOT)}"
    _, problem = prepare(row["id"], row, None, None, arguments)
    if problem:
        return problem, "the row leaves the table"
    folder = arguments.build / row["id"] / "proof"
    folder.mkdir()
    shutil.copy(script, folder)
    section = script.read_text().split("[files]", 1)[-1]
    for name in section.split():
        for source in (arguments.build / row["id"] / name, PROOFS / name,
                       *sorted((ROOT / "rtl").rglob(name))):
            if source.exists():
                shutil.copy(source, folder / name)
                break
        else:
            return "error", f"proof file {name} not found"
    try:
        completed = subprocess.run(["sby", "-f", script.name], cwd=folder,
                                   stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                   errors="replace", timeout=arguments.proof_timeout)
    except subprocess.TimeoutExpired:
        return "error", f"proof time-out after {arguments.proof_timeout} s"
    except OSError as error:
        return "error", f"proof could not run: {error}"
    (folder / "proof.log").write_text(completed.stdout)
    if completed.returncode == 0 and "DONE (PASS" in completed.stdout:
        return "equivalent", f"proved by {script.relative_to(ROOT)}"
    last = completed.stdout.strip().splitlines()[-1:] or ["no output"]
    return "error", f"proof failed: {last[0]}"


def run_row(row, arguments):
    start = time.monotonic()
    try:
        result, reason = judge_row(row, arguments)
    except OSError as error:
        result, reason = "error", f"could not run: {error}"
    return row, result, reason, time.monotonic() - start


def judge_row(row, arguments):
    if row["test"] == "equivalent":
        return prove(row, arguments)
    if row["test"] == "waived":
        return "waived", "reason in dv/mutants/README.rst"
    if row["test"] == "-":
        return "error", "no test named for this unit"
    list_path, words = find_test(row["test"])
    if not words:
        return "error", f"test {row['test']} is not registered"
    tests, problem = prepare(row["id"], row, words, list_path, arguments)
    if problem:
        return problem, "the row leaves the table"
    return run_test(row["id"], tests, row["test"], arguments)


def run_baseline(name, arguments):
    list_path, words = find_test(name)
    if not words:
        return name, False, "not registered"
    try:
        tests, _ = prepare(f"base-{name}", None, words, list_path, arguments)
        result, reason = run_test(f"base-{name}", tests, name, arguments)
    except OSError as error:
        return name, False, f"could not run: {error}"
    return name, result == "survived", reason


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--units", default="", help="units, all if empty")
    parser.add_argument("--ids", default="", help="row ids, all if empty")
    parser.add_argument("--test", default="", help="run the rows against this test instead")
    parser.add_argument("--build", type=Path, default=Path("build/mutants"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--tool", choices=("verilator", "sim"), default="verilator")
    parser.add_argument("--sim-command", default="")
    parser.add_argument("--proof-timeout", type=int, default=1200)
    parser.add_argument("--known", type=Path, default=ROOT / "dv" / "known_issues.txt")
    parser.add_argument("--plant", action="store_true",
                        help="only make the mutated copies, run nothing")
    parser.add_argument("--no-baseline", action="store_true",
                        help="skip the unmutated run of each test")
    arguments = parser.parse_args()
    arguments.build = (ROOT / arguments.build).resolve()
    try:
        arguments.build.relative_to(ROOT)
    except ValueError:
        print(f"FAIL  build folder {arguments.build} must lie inside {ROOT}")
        return 1

    rows = read_table(arguments.table)
    if arguments.units:
        units = set(re.split(r"[,\s]+", arguments.units.strip()))
        rows = [row for row in rows if row["unit"] in units]
    if arguments.ids:
        ids = set(re.split(r"[,\s]+", arguments.ids.strip()))
        rows = [row for row in rows if row["id"] in ids]
    if arguments.test:
        rows = [dict(row, test=arguments.test) for row in rows]
    if not rows:
        print("FAIL  no mutant selected")
        return 1
    arguments.build.mkdir(parents=True, exist_ok=True)
    if arguments.plant:
        for row in rows:
            _, problem = prepare(row["id"], row, None, None, arguments)
            print(f"{row['id']}  {problem or arguments.build / row['id']}")
        return 0

    # the unmutated copy must pass first, or a failure proves nothing
    failed = 0
    names = sorted({row["test"] for row in rows if row["test"] not in SETTLED | {"-"}})
    broken = set()
    if not arguments.no_baseline:
        with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
            for name, passed, reason in pool.map(lambda name: run_baseline(name, arguments),
                                                 names):
                print(f"{'PASS' if passed else 'FAIL'}  baseline {name}  {reason}".rstrip())
                if not passed:
                    broken.add(name)
                    failed += 1
        sys.stdout.flush()

    # mutants
    known = known_issues(arguments.known)
    counts = {}
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        # the equivalence proofs take the longest, so they start first
        ordered = sorted(rows, key=lambda row: row["test"] != "equivalent")
        futures = [pool.submit(run_row, row, arguments) for row in ordered
                   if row["test"] not in broken]
        for future in concurrent.futures.as_completed(futures):
            row, result, reason, seconds = future.result()
            counts[result] = counts.get(result, 0) + 1
            results.append((row, result, reason, seconds))
            label = result.upper()
            if result == "survived" and row["id"] in known:
                label = "KNOWN"
                reason = f"known issue: {known[row['id']]}"
            elif result not in {"killed"} | SETTLED:
                failed += 1
            print(f"{label:10} {row['id']}  {row['unit']:10} {row['test']:28} "
                  f"{seconds:6.0f} s  {reason}".rstrip())
            sys.stdout.flush()
    for row in rows:
        if row["test"] in broken:
            failed += 1
            print(f"{'ERROR':10} {row['id']}  {row['unit']:10} {row['test']:28}  baseline fails")

    results.sort(key=lambda entry: entry[0]["id"])
    with (arguments.build / "results.tsv").open("w") as stream:
        stream.write("id\tunit\ttest\tresult\tseconds\treason\n")
        for row, result, reason, seconds in results:
            stream.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{result}\t{seconds:.0f}\t"
                         f"{reason}\n")
    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
    print(f"{len(rows)} mutants: {summary or 'none run'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
