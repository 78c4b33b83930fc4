#!/usr/bin/env python3
"""Merge Verilator coverage of a suite run and report RTL line and branch coverage."""

import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
GOAL = 90.0


def main():
    run_dirs = [Path(name) for name in sys.argv[1:]]
    data = sorted(path for run_dir in run_dirs for path in run_dir.rglob("coverage.dat"))
    if not data:
        print(f"[coverage] no coverage data under {' '.join(sys.argv[1:])}")
        return 1
    info = run_dirs[0].parent.parent / "coverage.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info), *map(str, data)], check=True)

    # Count lines and branches of files under rtl/, macro models excluded
    totals = {"LF": 0, "LH": 0, "BRF": 0, "BRH": 0}
    counting = False
    for line in info.read_text().splitlines():
        if line.startswith("SF:"):
            source = line[3:]
            counting = "/rtl/" in source and "/rtl/macros/" not in source
        elif counting and line.startswith("DA:"):
            totals["LF"] += 1
            totals["LH"] += int(line.split(",")[1]) > 0
        elif counting and line.startswith("BRDA:"):
            totals["BRF"] += 1
            totals["BRH"] += line.split(",")[3] not in ("-", "0")
    lines = 100.0 * totals["LH"] / max(totals["LF"], 1)
    branches = 100.0 * totals["BRH"] / max(totals["BRF"], 1)
    print(f"[coverage] lines {lines:.1f} % of {totals['LF']}, "
          f"branches {branches:.1f} % of {totals['BRF']}")
    met = lines >= GOAL and branches >= GOAL
    print(f"coverage: {int(met)} passed, {int(not met)} failed")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
