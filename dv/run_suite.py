#!/usr/bin/env python3
"""Run every test module listed for a build, in parallel, and total the results."""

import argparse
import os
import re
import shlex
import subprocess
import sys
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
KNOWN_ISSUES = ROOT / "doc" / "known_issues.rst"


def known_failures():
    """Test names (module.test) listed as known failures."""
    if not KNOWN_ISSUES.exists():
        return set()
    return set(re.findall(r"``([A-Za-z0-9_]+\.[A-Za-z0-9_]+)``", KNOWN_ISSUES.read_text()))


def load_list(variant):
    entries = []
    for raw in (ROOT / "dv" / "tests" / f"{variant}.list").read_text().splitlines():
        line = raw.split("#")[0].strip()
        if line:
            testdir, top, module, *extra = shlex.split(line)
            entries.append((testdir, top, module, extra))
    return entries


def run_one(entry, variant, seed, sim, timeout):
    testdir, top, module, extra = entry
    build = ROOT / "build" / "suite" / variant / sim / module
    log = build.parent / f"{module}.log"
    build.mkdir(parents=True, exist_ok=True)
    cmd = [sys.executable, str(ROOT / "dv" / "run_cocotb.py"), "--sim", sim, "--top", top,
           "--module", module, "--testdir", str(ROOT / testdir), "--build", str(build),
           "--seed", str(seed), *extra]
    if sim == "verilator":
        cmd.append("--coverage")
    print(f"[suite] start {module}", flush=True)
    with open(log, "w") as out:
        try:
            proc = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    cases = []
    results = build / "results.xml"
    if results.exists():
        for case in ET.parse(results).iter("testcase"):
            failed = case.find("failure") is not None or case.find("error") is not None
            cases.append((f"{module}.{case.get('name')}", not failed))
    print(f"[suite] done  {module}: exit {code}, {sum(ok for _, ok in cases)}/{len(cases)} passed",
          flush=True)
    return module, code, cases, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--variant", default="olt", choices=["olt", "onu"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sim", default="sim", choices=["sim", "verilator"])
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1500)
    parser.add_argument("--only", default="", help="regular expression on module names")
    args = parser.parse_args()

    entries = [e for e in load_list(args.variant) if re.search(args.only, e[2])]
    known = known_failures()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = list(pool.map(lambda e: run_one(e, args.variant, args.seed, args.sim,
                                               args.timeout), entries))

    passed = failed = expected = 0
    for module, code, cases, log in runs:
        if not cases:
            failed += 1
            print(f"FAILED {module}: no results (exit {code}), see {log.relative_to(ROOT)}")
            continue
        for name, ok in cases:
            if ok:
                passed += 1
                if name in known:
                    print(f"NOW PASSES {name}: take it off the known-issues list")
            elif name in known:
                expected += 1
                print(f"KNOWN FAILURE {name}")
            else:
                failed += 1
                print(f"FAILED {name}, see {log.relative_to(ROOT)}")
    print(f"known failures, listed in doc/known_issues.rst: {expected}")
    print(f"{args.variant}: {passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
