#!/usr/bin/env python3
"""Prints the confidence log table of rtl/dof_grad_conf.sv, or checks it with --check."""

import argparse
import math
import re
import sys


def log_table():
    """round(16 * log2(1 + f / 16)) for f = 0..15, halves rounded up."""
    return [math.floor(16 * math.log2(1 + f / 16) + 0.5) for f in range(16)]


def table_text(values):
    entries = ",\n".join(f"    4'd{value}" for value in reversed(values))
    return f"  localparam logic [15:0][3:0] LOG_TABLE = {{\n{entries}\n  }};"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", metavar="RTL", help="compare with the table in this file")
    args = parser.parse_args()
    values = log_table()
    if not args.check:
        print(table_text(values))
        return 0
    with open(args.check) as handle:
        match = re.search(r"LOG_TABLE = \{([^}]*)\}", handle.read())
    found = [int(v) for v in re.findall(r"4'd(\d+)", match.group(1))][::-1] if match else []
    if found != values:
        print(f"LOG_TABLE in {args.check} is {found}, expected {values}")
        return 1
    print(f"LOG_TABLE in {args.check} matches")
    return 0


if __name__ == "__main__":
    sys.exit(main())
