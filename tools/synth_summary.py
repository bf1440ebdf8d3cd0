#!/usr/bin/env python3
"""Figures of a gatesyn run, one 'name value' line each, from its reports."""

import re
import sys
from pathlib import Path

SEQUENTIAL = re.compile(r"^(DFF|SDF|ASYNC_DFF)")
LATCH = re.compile(r"^(DHL|DLL)")
SHAPE = re.compile(r"_(\d+)x(\d+)$")
MACRO_BUDGET_BYTES = 1048576


class Missing(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.exists():
        raise Missing(f"{name}: no such report")
    return path.read_text()


def number(text, pattern, name):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise Missing(f"{name}: no line matches {pattern}")
    return float(match.group(1))


def cell_usage(text):
    cells = {}
    for line in text.splitlines():
        match = re.match(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$", line)
        if match:
            cells[match.group(3)] = (int(match.group(1)), float(match.group(2)))
    if not cells:
        raise Missing("cells.rpt: no cell lines")
    return cells


def checks_paths(text):
    paths = []
    for block in text.split("\nEndpoint ")[0:]:
        end = re.search(r"^(?:Endpoint )?([^,\s]+), slack (\S+)", block, re.MULTILINE)
        start = re.search(r"^Startpoint ([^,\s]+)", block, re.MULTILINE)
        if end and start:
            paths.append((float(end.group(2)), start.group(1), end.group(1)))
    if not paths:
        raise Missing("timing.rpt: no path with a slack")
    return paths


def estimate_paths(text):
    paths = []
    for match in re.finditer(r"^Path from (\S+) to (\S+): .*slack (-?[\d.]+)$", text, re.MULTILINE):
        paths.append((float(match.group(3)), match.group(1), match.group(2)))
    if not paths:
        raise Missing("estimate.rpt: no path with a slack")
    return sorted(paths)


def array_shapes(text):
    # words and width of each store, from the note that dof_ram prints once
    # for every set of parameters
    shapes = {}
    for path, words, width in re.findall(r"dof_ram (\S+): (\d+) x (\d+) bits in", text):
        shapes[store_name(path.split(".", 1)[1])] = (int(words), int(width))
    return shapes


def store_name(path):
    return ".".join(part for part in path.split(".") if not part.startswith("g_"))


def macro_instances(folder, macros):
    netlists = list(folder.glob("*.v"))
    if len(netlists) != 1:
        raise Missing(f"{len(netlists)} netlists in {folder}, expected one")
    instances = re.findall(r"^\s*(\S+)\s+\\(\S+)\s+\(", netlists[0].read_text(), re.MULTILINE)
    return [(cell, path) for cell, path in instances if cell in macros]


def stores(instances, shapes):
    totals = {}
    for cell, path in instances:
        array = path.split(".g_macros.")[0]
        name = store_name(array)
        shape = SHAPE.search(cell)
        total = totals.setdefault(name, [set(), 0, 0])
        total[0].add(array)
        total[1] += 1
        total[2] += int(shape.group(1)) * int(shape.group(2))
    lines = []
    for name, (arrays, count, bits) in sorted(totals.items()):
        if name not in shapes:
            raise Missing(f"synth.log: no dof_ram note for the store {name}")
        words, width = shapes[name]
        data = len(arrays) * words * width
        lines.append(f"store {name} {len(arrays)} {count} {bits // 8} {data // 8} "
                     f"{100.0 * data / bits:.1f}")
    return lines, sum(total[2] for total in totals.values())


def main():
    if len(sys.argv) < 2:
        print("usage: synth_summary.py REPORT_FOLDER [MACRO..]")
        return 2
    folder = Path(sys.argv[1])
    macros = set(sys.argv[2:])
    try:
        area = number(read(folder, "area.rpt"), r"^area\s+(-?[\d.]+)", "area.rpt")
        wns = number(read(folder, "wns.rpt"), r"^wns\s+(-?[\d.]+)", "wns.rpt")
        tns = number(read(folder, "tns.rpt"), r"^tns\s+(-?[\d.]+)", "tns.rpt")
        cells = cell_usage(read(folder, "cells.rpt"))
        unbuffered = checks_paths(read(folder, "timing.rpt"))
        from_inputs = checks_paths(read(folder, "inputs.rpt"))
        estimated = estimate_paths(read(folder, "estimate.rpt"))
        endpoints = read(folder, "endpoints.rpt")
        shapes = array_shapes(read(folder, "synth.log"))
        store_figures, store_bits = stores(macro_instances(folder, macros), shapes)
    except Missing as error:
        print(f"synth summary FAILED: {error}")
        return 1

    macro_count = macro_bits = 0
    macro_area = 0.0
    lines = []
    for name, (count, cell_area) in sorted(cells.items()):
        if name not in macros:
            continue
        shape = SHAPE.search(name)
        if not shape:
            print(f"synth summary FAILED: macro {name} has no WORDSxBITS shape in its name")
            return 1
        bits = count * int(shape.group(1)) * int(shape.group(2))
        macro_count += count
        macro_bits += bits
        macro_area += cell_area
        lines.append(f"macro {name} {count} {bits // 8}")
    if store_bits != macro_bits:
        print("synth summary FAILED: the macros of the netlist do not add up to those of cells.rpt")
        return 1
    lines += store_figures
    flops = sum(count for name, (count, _) in cells.items() if SEQUENTIAL.match(name))
    latches = sum(count for name, (count, _) in cells.items() if LATCH.match(name))
    failing = len(re.findall(r", slack -", endpoints))

    print(f"area_um2 {area:.1f}")
    print(f"macro_area_um2 {macro_area:.1f}")
    print(f"cell_area_um2 {area - macro_area:.1f}")
    print("\n".join(lines))
    print(f"macro_count {macro_count}")
    print(f"macro_bytes {macro_bits // 8}")
    print(f"flops {flops}")
    print(f"latches {latches}")
    print(f"unbuffered_wns_ps {wns:.1f}")
    print(f"unbuffered_tns_ps {tns:.1f}")
    print(f"unbuffered_failing_endpoints {failing}{'+' if failing >= 5000 else ''}")
    slack, start, end = min(unbuffered)
    print(f"unbuffered_worst {slack:.1f} {start} {end}")
    slack, start, end = min(from_inputs)
    print(f"unbuffered_worst_from_input {slack:.1f} {start} {end}")
    for slack, start, end in estimated[:4]:
        print(f"estimate_path {slack:.1f} {start} {end}")

    # macro capacity against the specification's budget
    print(f"macro_budget_bytes {MACRO_BUDGET_BYTES}")
    if macro_bits // 8 > MACRO_BUDGET_BYTES:
        print(f"synth summary FAILED: {macro_bits // 8} bytes of macros exceed the budget of "
              f"{MACRO_BUDGET_BYTES}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
