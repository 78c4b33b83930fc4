#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run the test meant to catch it."""

import argparse
import csv
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"


def run_mutant(row, seed, timeout):
    """Return 'killed', 'survived' or 'no-build' for one mutant."""
    work = ROOT / "build" / "mutants" / row["id"]
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        # Follow a line that moved to the nearest place its text still holds
        found = [number for number, text in enumerate(lines) if row["old"] in text]
        if not found:
            return row, "line-gone"
        index = min(found, key=lambda number: abs(number - index))
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))

    module, _, testcase = row["test"].partition(".")
    testdir, top, extra = row["testdir"], row["top"], row["args"].split()
    cmd = [sys.executable, str(ROOT / "dv" / "run_cocotb.py"), "--top", top, "--module", module,
           "--testcase", testcase, "--testdir", str(ROOT / testdir), "--build", str(work / "sim"),
           "--seed", str(seed), "-f", str(work / "rtl" / f"{row['build']}.f"),
           "-f", str(work / "rtl" / "macros.f"), *extra]
    try:
        proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=timeout,
                              start_new_session=True)
    except subprocess.TimeoutExpired as expired:
        # A wall-clock time-out is no kill, only the testbench's cycle watchdog is
        (work / "run.log").write_text(str(expired.stdout or ""))
        return row, "timeout"
    (work / "run.log").write_text(proc.stdout + proc.stderr)
    results = work / "sim" / "results.xml"
    if not results.exists():
        return row, "no-build"
    # A run in which no test started, such as a test name that matches none, is no kill
    if not any(True for _ in ET.parse(results).iter("testcase")):
        return row, "no-run"
    return row, "survived" if proc.returncode == 0 else "killed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds per mutant")
    parser.add_argument("--units", default="", help="comma-separated units, default all enabled")
    args = parser.parse_args()

    with open(TABLE) as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t") if row["test"]]
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units.split(",")]
    print(f"[mutants] {len(rows)} mutants with a catching test", flush=True)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_mutant(row, args.seed, args.timeout), rows))

    waived = {row["id"] for row in rows if row.get("waiver")}
    survivors = 0
    for row, outcome in results:
        print(f"[mutants] {row['id']:>3} {row['unit']:<7} {outcome:<9} {row['file']}:{row['line']}")
        if outcome != "killed" and row["id"] not in waived:
            survivors += 1
    killed = sum(outcome == "killed" for _, outcome in results)
    print(f"mutants: {killed} passed, {survivors} failed")
    return 0 if survivors == 0 and killed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
