#!/usr/bin/env python3
"""Regenerate every committed case and require the files to match."""

import filecmp
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
CASES = ROOT / "dv" / "tests" / "cases"


def main():
    with tempfile.TemporaryDirectory() as folder:
        subprocess.run([sys.executable, str(ROOT / "dv" / "gen" / "dof_gen.py"), "--out", folder],
                       check=True, stdout=subprocess.DEVNULL)
        fresh = Path(folder)
        names = sorted(path.name for path in fresh.iterdir() if path.is_dir())
        if not names:
            print("no case generated")
            return 1
        differ = []
        for name in names:
            compare = filecmp.dircmp(CASES / name, fresh / name)
            if compare.left_only or compare.right_only or compare.diff_files:
                differ.append(name)
        for name in differ:
            print(f"case {name} differs from its generator output")
        print(f"{len(names) - len(differ)} of {len(names)} cases match")
        return 1 if differ else 0


if __name__ == "__main__":
    sys.exit(main())
