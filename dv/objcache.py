#!/usr/bin/env python3
"""Compile one C++ file, taking the Verilator runtime library from a shared cache."""

import hashlib
import os
import shutil
import subprocess
import sys
from pathlib import Path


def cached_object(arguments):
    """The cache entry of a runtime library compile, or None for any other compile."""
    folder = os.environ.get("DOF_OBJECT_CACHE")
    if not folder or "-c" not in arguments or "-o" not in arguments:
        return None, None
    output_index = arguments.index("-o") + 1
    if output_index >= len(arguments):
        return None, None
    source = Path(arguments[-1])
    if not (source.is_absolute() and source.name.startswith("verilated")
            and source.suffix == ".cpp" and source.parent.name == "include"):
        return None, None

    # every flag counts, and the source and the headers beside it by their content, so
    # that another Verilator install misses
    key = hashlib.sha1()
    for index, word in enumerate(arguments):
        if index != output_index:
            key.update(word.encode() + b"\0")
    for path in [source] + sorted(source.parent.glob("*.h")):
        key.update(path.name.encode() + b"\0" + path.read_bytes())
    return Path(folder) / f"{source.stem}-{key.hexdigest()[:16]}.o", Path(arguments[output_index])


def main():
    arguments = sys.argv[1:]
    if not arguments:
        return 2
    entry, output = cached_object(arguments)
    if entry is not None and entry.exists():
        shutil.copyfile(entry, output)
        return 0
    code = subprocess.call(arguments)
    if code == 0 and entry is not None:
        entry.parent.mkdir(parents=True, exist_ok=True)
        partial = entry.with_name(f"{entry.name}.{os.getpid()}")
        shutil.copyfile(output, partial)
        os.replace(partial, entry)
    return code


if __name__ == "__main__":
    sys.exit(main())
