#!/usr/bin/env python3
"""Line, branch and cover point coverage of each build from its Verilator suite run."""

import argparse
import json
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_cocotb import read_filelist  # noqa: E402
from run_suite import load_jobs  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
GOAL = 90.0
PLANS = ["doc/verification.rst", "doc/verification_onu.rst", "doc/verification_upstream.rst",
         "doc/verification_crypt.rst"]
COVER_FILE = "cover_points.json"
PRAGMA = re.compile(r"/\*\s*verilator\s+coverage_off\s*\*/(.*)")


def rst_section(text, title):
    """Body of the section with this title, up to the next heading."""
    lines = text.splitlines()
    for i in range(len(lines) - 1):
        if lines[i].strip() == title and re.fullmatch(r"[-=~^]{3,}", lines[i + 1].strip()):
            body = []
            for j in range(i + 2, len(lines)):
                if j + 1 < len(lines) and lines[j + 1].strip() and lines[j].strip() \
                        and re.fullmatch(r"[-=~^]{3,}", lines[j + 1].strip()) \
                        and not lines[j].startswith(("=", " ")):
                    break
                body.append(lines[j])
            return body
    return None


def table_rows(body):
    """Rows of the simple tables in a section whose first cell is a ``name``."""
    rows = []
    for line in body or []:
        match = re.match(r"``([a-z0-9_]+)``\s*(.*)", line)
        if match:
            rows.append((match.group(1), match.group(2).strip()))
        elif rows and line.startswith(" ") and line.strip() and not line.strip().startswith("="):
            name, rest = rows[-1]
            rows[-1] = (name, f"{rest} {line.strip()}")
    return rows


def build_files(build):
    """RTL files of a build, macro models excluded."""
    files = read_filelist(ROOT / "rtl" / f"{build}.f")
    return sorted(f for f in files if "/rtl/macros/" not in f)


def merge(build, data, out):
    """Merge the runs of a build and return per-file line and branch counts."""
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "coverage.dat"
    info = out / "coverage.info"
    for path in (merged, info, out / "coverage_by_source.dat"):
        if path.exists():
            path.unlink()
    print(f"[coverage] {build}: merging {len(data)} runs", flush=True)
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)], check=True)
    # Count each point once per source line and arm, hit when any instance of any
    # parameter set reached it: drop the hierarchy and the page's parameter suffix
    by_source = out / "coverage_by_source.dat"
    text = re.sub(rb"\x01h\x02[^\x01']*", b"", merged.read_bytes())
    text = re.sub(rb"(\x01page\x02[^/\x01']*/)([^\x01']*)",
                  lambda m: m.group(1) + m.group(2).split(b"__")[0].rstrip(b"_"), text)
    by_source.write_bytes(text)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(by_source)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"),
                    "--annotate-min", "1", str(merged)], check=True, stdout=subprocess.DEVNULL)

    counts = {}
    source = None
    for line in info.read_text().splitlines():
        if line.startswith("SF:"):
            source = str(Path(line[3:]).resolve())
            counts.setdefault(source, [0, 0, 0, 0])
        elif line.startswith("DA:"):
            counts[source][0] += 1
            counts[source][1] += int(line.split(",")[1]) > 0
        elif line.startswith("BRDA:"):
            counts[source][2] += 1
            counts[source][3] += line.split(",")[3] not in ("-", "0")
    return counts


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def exclusions(files):
    """Coverage pragmas in the RTL as (file, line, reason)."""
    found = []
    for name in files:
        for number, line in enumerate(Path(name).read_text().splitlines(), 1):
            match = PRAGMA.search(line)
            if match:
                reason = match.group(1).strip()
                found.append((Path(name).relative_to(ROOT).as_posix(), number,
                              reason[2:].strip() if reason.startswith("//") else ""))
    return found


def check_exclusions(files, problems):
    """Every pragma gives its reason and is listed in the plan's exclusion table."""
    plan = (ROOT / PLANS[0]).read_text()
    body = rst_section(plan, "Exclusions") or []
    listed = {}
    for line in body:
        match = re.match(r"(rtl/\S+\.sv)\s", line)
        if match:
            listed[match.group(1)] = listed.get(match.group(1), 0) + 1
    pragmas = exclusions(files)
    names = {Path(f).relative_to(ROOT).as_posix() for f in files}
    listed = {name: count for name, count in listed.items() if name in names}
    in_rtl = {}
    for name, number, reason in pragmas:
        in_rtl[name] = in_rtl.get(name, 0) + 1
        if not reason:
            problems.append(f"exclusion at {name}:{number} gives no reason")
    for name in sorted(set(in_rtl) | set(listed)):
        if in_rtl.get(name, 0) != listed.get(name, 0):
            problems.append(f"{name} has {in_rtl.get(name, 0)} exclusions in the RTL and "
                            f"{listed.get(name, 0)} in the exclusion table of {PLANS[0]}")
    return pragmas


def job_folders(build, suite):
    """Build folders of the test cases of a build's list."""
    return [suite / build / "verilator" / module / name for _, _, module, name, _ in load_jobs(build)]


def report_build(build, suite, out, worst, problems):
    data = []
    for folder in job_folders(build, suite):
        path = folder / "coverage.dat"
        if path.exists():
            data.append(path)
        else:
            problems.append(f"{build}: no coverage data from {folder.relative_to(ROOT)}")
    if not data:
        return

    files = build_files(build)
    counts = merge(build, data, out / build)
    rows = [(Path(f).relative_to(ROOT).as_posix(), *counts[f]) for f in files if f in counts]
    absent = [Path(f).relative_to(ROOT).as_posix() for f in files if f not in counts]
    lines = sum(r[1] for r in rows), sum(r[2] for r in rows)
    branches = sum(r[3] for r in rows), sum(r[4] for r in rows)

    # List the files with the most missed branches and lines
    rows.sort(key=lambda r: (r[3] - r[4], r[1] - r[2]), reverse=True)
    print(f"[coverage] {build}: files with the most missed branches")
    print(f"  {'file':40} {'lines':>15} {'branches':>17}")
    for name, line_total, line_hit, branch_total, branch_hit in rows[:worst]:
        print(f"  {name:40} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
              f" {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    if absent:
        print(f"[coverage] {build}: no instrumented code in {', '.join(absent)}")
    pragmas = exclusions(files)
    print(f"[coverage] {build}: {len(pragmas)} exclusions in the RTL")
    print(f"[coverage] annotated sources in {(out / build / 'annotated').relative_to(ROOT)}")

    # A merge that matched no file of the build measured nothing
    if lines[0] == 0 or branches[0] == 0:
        problems.append(f"{build}: the coverage data name no line or branch of the build's RTL")
        return
    line_pct = percent(lines[1], lines[0])
    branch_pct = percent(branches[1], branches[0])
    print(f"[coverage] {build}: lines {line_pct:.1f} % ({lines[1]} of {lines[0]}), "
          f"branches {branch_pct:.1f} % ({branches[1]} of {branches[0]})", flush=True)
    if line_pct < GOAL:
        problems.append(f"{build}: lines {line_pct:.1f} % under {GOAL:.0f} %")
    if branch_pct < GOAL:
        problems.append(f"{build}: branches {branch_pct:.1f} % under {GOAL:.0f} %")


def report_cover_points(suite, builds, problems):
    """Every cover point of the plans is hit or listed as missed with a reason."""
    planned, missed = {}, {}
    for page in PLANS:
        text = (ROOT / page).read_text()
        body = rst_section(text, "Cover points")
        if body is None:
            problems.append(f"{page} has no Cover points section")
            continue
        for name, rest in table_rows(body):
            if name in planned:
                problems.append(f"cover point {name} is named twice in the plans")
            planned[name] = page
        for name, reason in table_rows(rst_section(text, "Cover points not reached")):
            missed[name] = reason

    hits = {}
    for build in builds:
        for path in [f / COVER_FILE for f in job_folders(build, suite) if (f / COVER_FILE).exists()]:
            for name, count in json.loads(path.read_text()).items():
                hits[name] = hits.get(name, 0) + count
    for name in sorted(set(hits) - set(planned)):
        problems.append(f"cover point {name} was hit but is in no plan")
    for name in sorted(set(missed) - set(planned)):
        problems.append(f"cover point {name} is listed as missed but is in no plan")

    reached = [name for name in planned if hits.get(name)]
    print(f"[coverage] cover points: {len(reached)} of {len(planned)} hit")
    for name in sorted(planned):
        if hits.get(name):
            continue
        if missed.get(name):
            print(f"  missed {name}: {missed[name]}")
        else:
            problems.append(f"cover point {name} of {planned[name]} was neither hit nor "
                            "listed as missed")
    for name in sorted(set(missed) & set(reached)):
        print(f"  now hit {name}: take it off the missed list")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--builds", nargs="+", default=["olt", "onu"])
    parser.add_argument("--suite", default=str(ROOT / "build" / "suite"))
    parser.add_argument("--out", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--worst", type=int, default=12, help="files listed per build")
    args = parser.parse_args()

    problems = []
    for build in args.builds:
        report_build(build, Path(args.suite).resolve(), Path(args.out).resolve(), args.worst,
                     problems)
    check_exclusions(sorted({f for build in args.builds for f in build_files(build)}), problems)
    report_cover_points(Path(args.suite).resolve(), args.builds, problems)

    for problem in problems:
        print(f"FAILED {problem}")
    print(f"coverage: {int(not problems)} passed, {int(bool(problems))} failed")
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
