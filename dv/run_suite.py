#!/usr/bin/env python3
"""Run every test of a build's list, one job per test case, and total the results."""

import argparse
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
KNOWN_ISSUES = ROOT / "doc" / "known_issues.rst"
DURATIONS = ROOT / "dv" / "tests" / "durations.tsv"
DURATIONS_HEADER = ("# Seconds of each test case, written by `python3 dv/run_suite.py --record`\n"
                    "# or `--record-from LOG`. The runner writes CPU seconds. A row that no later\n"
                    "# run has rewritten holds the wall seconds of a clean-clone CI run on 8 cores.\n"
                    "# The runner starts the longest cases first; a case not listed starts first.\n"
                    "# build\tsimulator\tcase\tseconds\n")


def known_failures():
    """Test names (module.test) listed as known failures."""
    if not KNOWN_ISSUES.exists():
        return set()
    return set(re.findall(r"``([A-Za-z0-9_]+\.[A-Za-z0-9_]+)``", KNOWN_ISSUES.read_text()))


def test_names(testdir, module):
    """Names of the cocotb tests of a module, in file order."""
    source = (ROOT / testdir / f"{module}.py").read_text()
    return re.findall(r"^@cocotb\.test\b[^\n]*\n(?:@[^\n]*\n)*async def (\w+)", source, re.M)


def load_jobs(variant):
    """One job per test case of every module listed for the build."""
    jobs = []
    for raw in (ROOT / "dv" / "tests" / f"{variant}.list").read_text().splitlines():
        line = raw.split("#")[0].strip()
        if not line:
            continue
        testdir, top, module, *extra = shlex.split(line)
        names = test_names(testdir, module)
        if not names:
            raise SystemExit(f"[suite] no cocotb tests found in {testdir}/{module}.py")
        for name in names:
            jobs.append((testdir, top, module, name, extra))
    return jobs


def read_durations():
    """Recorded seconds of every case, keyed by (build, simulator, module.case)."""
    table = {}
    if DURATIONS.exists():
        for line in DURATIONS.read_text().splitlines():
            if line and not line.startswith("#"):
                variant, sim, case, seconds = line.split("\t")
                table[(variant, sim, case)] = float(seconds)
    return table


def write_durations(table):
    rows = [f"{v}\t{s}\t{c}\t{seconds:.0f}\n" for (v, s, c), seconds in sorted(table.items())]
    DURATIONS.write_text(DURATIONS_HEADER + "".join(rows))


def record_from_log(path, table):
    """Take each case's run time from the lines that a run of this runner printed."""
    sim = None
    for line in Path(path).read_text().splitlines():
        header = re.match(r"\[suite\] .* on (sim|verilator): ", line)
        if header:
            sim = header.group(1)
        case = re.match(r"\[suite\] (?:pass|FAIL) (olt|onu) (\S+) in \d+ s, (\d+) s CPU", line)
        if case and sim:
            table[(case.group(1), sim, case.group(2))] = float(case.group(3))


def wait_cpu(proc, timeout):
    """Exit code and CPU seconds of a run and every process it waited for.

    The CPU time is taken from the child's own resource usage, because wall
    time on a shared machine says little about the cost of a case."""
    expired = threading.Event()

    def expire():
        expired.set()
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, expire)
    timer.start()
    _, status, usage = os.wait4(proc.pid, 0)
    timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    code = "timeout" if expired.is_set() else proc.returncode
    return code, usage.ru_utime + usage.ru_stime


def run_one(job, variant, seed, sim, timeout):
    testdir, top, module, name, extra = job
    build = ROOT / "build" / "suite" / variant / sim / module / name
    log = build / "run.log"
    build.mkdir(parents=True, exist_ok=True)
    cmd = [sys.executable, str(ROOT / "dv" / "run_cocotb.py"), "--sim", sim, "--top", top,
           "--module", module, "--testcase", name, "--testdir", str(ROOT / testdir),
           "--build", str(build), "--seed", str(seed), *extra]
    if sim == "verilator":
        cmd.append("--coverage")
    start = time.monotonic()
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        code, cpu = wait_cpu(proc, timeout)
    seconds = time.monotonic() - start
    cases = []
    results = build / "results.xml"
    if results.exists():
        for case in ET.parse(results).iter("testcase"):
            failed = case.find("failure") is not None or case.find("error") is not None
            cases.append((f"{module}.{case.get('name')}", not failed))
    verdict = "pass" if cases and all(ok for _, ok in cases) and code == 0 else "FAIL"
    print(f"[suite] {verdict} {variant} {module}.{name} in {seconds:.0f} s, {cpu:.0f} s CPU "
          f"(exit {code})", flush=True)
    return variant, f"{module}.{name}", code, cases, log, cpu


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--variant", nargs="+", default=["olt"], choices=["olt", "onu"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sim", default="sim", choices=["sim", "verilator"])
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=2400)
    parser.add_argument("--only", default="", help="regular expression on module names")
    parser.add_argument("--record", action="store_true",
                        help="write each case's run time into the durations table")
    parser.add_argument("--record-from", metavar="LOG",
                        help="write the run times that a log of this runner gives, and run nothing")
    args = parser.parse_args()

    # Start the longest cases of every build first so that none ends the run alone
    durations = read_durations()
    if args.record_from:
        record_from_log(args.record_from, durations)
        write_durations(durations)
        print(f"[suite] {len(durations)} run times in {DURATIONS.relative_to(ROOT)}")
        return 0
    jobs = [(variant, job) for variant in args.variant for job in load_jobs(variant)
            if re.search(args.only, job[2])]
    def order(variant_job):
        variant, (_, top, module, name, _) = variant_job
        seconds = durations.get((variant, args.sim, f"{module}.{name}"))
        if seconds is None:
            # Guess for a case not yet timed: end-to-end, then top-level, then unit tests
            return (0, 0 if top == "tb_e2e" else 1 if top.startswith("gep_") else 2)
        return (1, -seconds)

    jobs.sort(key=order)
    known = known_failures()
    print(f"[suite] {' and '.join(args.variant)} on {args.sim}: {len(jobs)} test cases, "
          f"{args.jobs} at a time", flush=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = list(pool.map(lambda vj: run_one(vj[1], vj[0], args.seed, args.sim,
                                                args.timeout), jobs))

    totals = {variant: [0, 0, 0] for variant in args.variant}
    cpu = {variant: 0.0 for variant in args.variant}
    for variant, name, code, cases, log, cpu_seconds in runs:
        total = totals[variant]
        cpu[variant] += cpu_seconds
        where = log.relative_to(ROOT)
        if args.record and cases:
            durations[(variant, args.sim, name)] = cpu_seconds
        if not cases:
            if name in known:
                total[2] += 1
                print(f"KNOWN FAILURE {variant} {name}: no results (exit {code})")
            else:
                total[1] += 1
                print(f"FAILED {variant} {name}: no results (exit {code}), see {where}")
            continue
        for case, reported in cases:
            # Count a failed assertion that ends the simulator after a reported pass
            ok = reported and code == 0
            why = f": the run exited {code}" if reported else ""
            if ok:
                total[0] += 1
                if case in known:
                    print(f"NOW PASSES {variant} {case}: take it off the known-issues list")
            elif case in known:
                total[2] += 1
                print(f"KNOWN FAILURE {variant} {case}{why}")
            else:
                total[1] += 1
                print(f"FAILED {variant} {case}{why}, see {where}")
    if args.record:
        write_durations(durations)
    for variant, (passed, failed, expected) in totals.items():
        print(f"known failures of {variant}, listed in doc/known_issues.rst: {expected}")
        print(f"{variant}: {passed} passed, {failed} failed")
        print(f"{variant}: {cpu[variant]:.0f} s CPU on {args.sim}")
    return 0 if all(t[1] == 0 and t[0] > 0 for t in totals.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
