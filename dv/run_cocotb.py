#!/usr/bin/env python3
"""Build and run one cocotb test module on the simulator or on Verilator."""

import argparse
import fcntl
import hashlib
import os
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def read_filelist(path, seen=None):
    """Expand a .f list into source paths; -F and -f nest relative to the list."""
    path = Path(path).resolve()
    files = []
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith(("-F ", "-f ")):
            files += read_filelist(path.parent / line[3:].strip())
        else:
            files.append(str(path.parent / line))
    return files


def count_results(xml_path):
    tree = ET.parse(xml_path)
    passed = failed = skipped = 0
    for case in tree.iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
            print(f"FAIL {case.get('classname')}.{case.get('name')}", flush=True)
        elif case.find("skipped") is not None:
            skipped += 1
        else:
            passed += 1
    return passed, failed, skipped


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", choices=["sim", "verilator"], default="sim")
    parser.add_argument("--top", required=True)
    parser.add_argument("--module", required=True, help="cocotb test module")
    parser.add_argument("--testcase", action="append", default=[],
                        help="run only the tests of these names")
    parser.add_argument("--build", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("-f", dest="filelists", action="append", default=[])
    parser.add_argument("--src", action="append", default=[])
    parser.add_argument("-G", dest="params", action="append", default=[])
    parser.add_argument("-D", dest="defines", action="append", default=[])
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--testdir", default=str(ROOT / "dv" / "tests"))
    args = parser.parse_args()

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    sources = []
    for flist in args.filelists:
        sources += read_filelist(flist)
    sources += [str(Path(s).resolve()) for s in args.src]
    # Build the unit testbench wrappers with the modules they share
    tb_dir = ROOT / "dv" / "tb"
    if any(Path(s).parent == tb_dir for s in sources):
        sources += read_filelist(tb_dir / "common.f")
    # Name every file once when several lists share the common files
    sources = list(dict.fromkeys(sources))
    results = build / "results.xml"
    # Remove old results, coverage and cover points so that a run that dies leaves none behind
    for name in ("results.xml", "coverage.dat", "cover_points.json"):
        if (build / name).exists():
            (build / name).unlink()

    env = dict(os.environ)
    pythonpath = [str(Path(args.testdir).resolve()), str(ROOT / "dv")]
    env["PYTHONPATH"] = os.pathsep.join(pythonpath + [env.get("PYTHONPATH", "")])
    env["COCOTB_TEST_MODULES"] = args.module
    env["COCOTB_TOPLEVEL"] = args.top
    env["COCOTB_RANDOM_SEED"] = str(args.seed)
    env["COCOTB_RESULTS_FILE"] = str(results)
    env["GEP_SEED"] = str(args.seed)
    names = [name for name in args.testcase if name]
    test_filter = rf"\.({'|'.join(names)})$" if names else None
    if test_filter:
        env["COCOTB_TEST_FILTER"] = test_filter
    env["PYGPI_PYTHON_BIN"] = sys.executable
    libpython = subprocess.check_output(["cocotb-config", "--libpython"], text=True).strip()
    entry = subprocess.check_output(
        [sys.executable, "-m", "cocotb_tools.config", "--pygpi-entry-point"], text=True
    ).strip()
    env["GPI_USERS"] = f"{libpython};{entry}"

    print(f"[run] {args.sim} {args.top} {args.module} seed {args.seed}", flush=True)
    if args.sim == "sim":
        cmd = [str(ROOT / "tools" / "sim-cocotb"), args.top, str(args.seed), *sources]
        cmd += [f"-G{p}" for p in args.params]
        cmd += [f"-D{d}" for d in args.defines]
        proc = subprocess.run(cmd, cwd=build, env=env)
    else:
        from cocotb_tools.runner import get_runner

        sys.path[:0] = pythonpath

        runner = get_runner("verilator")
        build_args = ["--assert", "-Wno-fatal", "--timescale", "1ns/1ps", "-Wno-lint", "-Wno-style"]
        if args.coverage:
            build_args += ["--coverage-line", "--coverage-user"]
        params = dict(p.split("=", 1) for p in args.params)
        defines = {d.split("=")[0]: (d.split("=") + ["1"])[1] for d in args.defines}

        # Compile the model's hot code at -O1, which runs the tests as fast as the default -Os
        # at two thirds of the compile time, and share the runtime objects between models
        make_vars = ["OPT_FAST=-O1"]
        if shutil.which("ccache"):
            make_vars.append("OBJCACHE=ccache")
            os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
        os.environ["MAKEFLAGS"] = " ".join(make_vars)

        # Build each model once for every test that compiles the same sources the same way
        key = repr((args.top, sources, build_args, sorted(params.items()), sorted(defines.items()),
                    make_vars))
        model = ROOT / "build" / "models" / f"{args.top}-{hashlib.sha1(key.encode()).hexdigest()[:12]}"
        model.mkdir(parents=True, exist_ok=True)
        with open(model / "build.lock", "w") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            runner.build(sources=sources, hdl_toplevel=args.top, build_dir=str(model),
                         build_args=build_args, parameters=params, defines=defines,
                         always=False, waves=False)
        runner.test(hdl_toplevel=args.top, test_module=args.module, build_dir=str(model),
                    test_dir=str(build), results_xml=str(results), seed=args.seed,
                    test_args=[], pre_cmd=None,
                    extra_env={"GEP_SEED": env["GEP_SEED"]},
                    test_filter=test_filter,
                    plusargs=[f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2"])
        proc = subprocess.CompletedProcess([], 0)

    if not results.exists():
        print(f"[run] no results from {args.module}: the run crashed or never started", flush=True)
        return 1
    passed, failed, skipped = count_results(results)
    print(f"{args.module}: {passed} passed, {failed} failed", flush=True)
    if proc.returncode != 0 and failed == 0:
        print(f"[run] simulator exited {proc.returncode}", flush=True)
        return 1
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
