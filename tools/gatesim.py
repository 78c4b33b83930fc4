#!/usr/bin/env python3
"""Gate-level cocotb test and X-start check of a build netlist on Poppy."""

import argparse
import os
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from run_cocotb import count_results, read_filelist  # noqa: E402

FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
CELL_MODELS = FLOW_HOME / "platforms" / "asap7" / "verilog" / "stdcell"


def netlist_sources(netlist):
    """The netlist, the macro simulation models and the ASAP7 RVT cell models."""
    cells = sorted(str(path) for path in CELL_MODELS.glob("*RVT*.v"))
    if not cells:
        raise SystemExit(f"[gatesim] FAIL: no RVT cell models in {CELL_MODELS}")
    return [str(Path(netlist).resolve()), *read_filelist(ROOT / "rtl" / "macros.f"), *cells,
            str(CELL_MODELS / "empty.v")]


def run_test(args, build):
    """One cocotb test against the netlist; cocotb results decide, not the exit code."""
    env = dict(os.environ)
    testdir = str(Path(args.testdir).resolve())
    env["PYTHONPATH"] = os.pathsep.join([testdir, str(ROOT / "dv"), env.get("PYTHONPATH", "")])
    results = build / "results.xml"
    if results.exists():
        results.unlink()
    env.update({
        "COCOTB_TEST_MODULES": args.module,
        "COCOTB_TOPLEVEL": args.top,
        "COCOTB_RANDOM_SEED": str(args.seed),
        "COCOTB_RESULTS_FILE": str(results),
        "COCOTB_TEST_FILTER": rf"\.{args.testcase}$",
        "GEP_SEED": str(args.seed),
        "PYGPI_PYTHON_BIN": sys.executable,
    })
    libpython = subprocess.check_output(["cocotb-config", "--libpython"], text=True).strip()
    entry = subprocess.check_output(
        [sys.executable, "-m", "cocotb_tools.config", "--pygpi-entry-point"], text=True).strip()
    env["GPI_USERS"] = f"{libpython};{entry}"
    vpi = subprocess.check_output(["cocotb-config", "--lib-name-path", "vpi", "icarus"],
                                  text=True).strip()
    cmd = ["poppy", "sim", *netlist_sources(args.netlist), "-nospecify", "--top", args.top,
           "--timescale", "1ns/1ps", "-vpi", vpi, "--seed", str(args.seed)]
    print(f"[gatesim] {args.module}.{args.testcase} on {args.netlist}, seed {args.seed}",
          flush=True)
    proc = subprocess.run(cmd, cwd=build, env=env)
    if not results.exists():
        print("[gatesim] FAIL: no results file, the run crashed or never started", flush=True)
        return 1
    passed, failed, _ = count_results(results)
    print(f"[gatesim] {passed} passed, {failed} failed, simulator exit {proc.returncode}",
          flush=True)
    return 0 if passed == 1 and failed == 0 else 1


def run_xstart(args, build):
    """The X-start bench against the netlist, with every register and memory unknown."""
    cmd = ["poppy", "sim", *netlist_sources(args.netlist), str(ROOT / "dv" / "tb" / "tb_xstart.sv"),
           "-nospecify", "--top", "tb_xstart", "--timescale", "1ns/1ps"]
    if args.top == "gep_olt":
        cmd.append("+define+GEP_XSTART_OLT")
    print(f"[xstart] {args.top} netlist {args.netlist}", flush=True)
    log = build / "xstart.log"
    with open(log, "w") as out:
        proc = subprocess.run(cmd, cwd=build, stdout=out, stderr=subprocess.STDOUT)
    text = log.read_text()
    for line in text.splitlines():
        if "[xstart]" in line or "ERROR" in line:
            print(line, flush=True)
    passed = proc.returncode == 0 and "[xstart] PASS" in text and "[xstart] FAIL" not in text
    if not passed:
        print(f"[xstart] FAIL, simulator exit {proc.returncode}, log {log}", flush=True)
    return 0 if passed else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True, choices=["gep_olt", "gep_onu"])
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--xstart", action="store_true", help="run the X-start bench")
    parser.add_argument("--testdir", default=str(ROOT / "dv" / "tests" / "top"))
    parser.add_argument("--module", default="")
    parser.add_argument("--testcase", default="")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    if not Path(args.netlist).is_file():
        print(f"[gatesim] FAIL: no netlist at {args.netlist}", flush=True)
        return 1
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    code = run_xstart(args, build) if args.xstart else run_test(args, build)
    verdict = "PASS" if code == 0 else "FAIL"
    print(f"[gatesim] {verdict} in {time.monotonic() - start:.0f} s", flush=True)
    return code


if __name__ == "__main__":
    sys.exit(main())
