#!/usr/bin/env python3
"""Draw mutant lines of one unit with shuf and append them to the mutant table."""

import argparse
import csv
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "testdir", "top", "build",
          "args", "waiver"]

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),       # only outside assignments, see apply_operator
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
]

CONTROL = re.compile(r"\b(if|else|case|state|valid|ready|busy|full|empty|enable|done|ack|req)\b")


def added_lines(path, since):
    """Numbers of the lines of a file that are new or changed since a git revision."""
    # Ignore whitespace so that lines only reformatted since then do not count as new
    command = ["git", "diff", "-U0", "-w", "--no-color", since, "--", str(path)]
    diff = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, check=True).stdout
    numbers = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start, count = int(hunk.group(1)), int(hunk.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def candidate_lines(unit, files=(), since=None):
    """Lines of logic in a unit's own files: no comments, declarations or assertions."""
    lines = []
    paths = sorted((ROOT / "rtl" / unit).glob("*.sv"))
    if files:
        wanted = {(ROOT / name).resolve() for name in files}
        paths = [path for path in paths if path.resolve() in wanted]
    for path in paths:
        fresh = added_lines(path, since) if since else None
        in_assert = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            stripped = text.strip()
            if "`ifndef SYNTHESIS" in stripped:
                in_assert = True
            if in_assert:
                if "`endif" in stripped:
                    in_assert = False
                continue
            if not stripped or stripped.startswith(("//", "input", "output", "logic", "localparam",
                                                    "parameter", "typedef", "module", "import",
                                                    "end", "begin", ".", ")", "(", "`")):
                continue
            # Reset tests are left out, because every test kills them at once
            if "rst_n" in stripped or "presetn" in stripped:
                continue
            if fresh is not None and number not in fresh:
                continue
            if any(apply_operator(stripped, op) for op in OPERATORS):
                lines.append((path.relative_to(ROOT).as_posix(), number, text))
    return lines


def apply_operator(text, operator):
    """Return the line with the operator applied once, or None if it does not apply."""
    old, new = operator
    code = text.split("//")[0]
    if old not in code:
        return None
    if old == "<=":
        # Only a '<=' inside parentheses is a comparison, the rest are assignments
        depth = 0
        for index, char in enumerate(code):
            depth += (char == "(") - (char == ")")
            if depth > 0 and code.startswith("<=", index):
                return code[:index] + "<" + code[index + 2:]
        return None
    if old == "!" and ("!=" in code or not re.search(r"!\s*[\w(]", code)):
        return None
    return code.replace(old, new, 1).rstrip()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit")
    parser.add_argument("count", type=int)
    parser.add_argument("--seed", default="groton-epon")
    parser.add_argument("--since", metavar="REV",
                        help="draw only among lines added or changed since this git revision")
    parser.add_argument("--file", action="append", default=[],
                        help="draw only in this file of the unit, relative to the repository")
    parser.add_argument("--first", choices=["control", "data"], default="control",
                        help="kind of the first line drawn")
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        with open(TABLE) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in rows}

    lines = [entry for entry in candidate_lines(args.unit, args.file, args.since)
             if (entry[0], str(entry[1])) not in taken]
    print(f"[draw] {len(lines)} candidate lines in {args.unit}")
    if not lines:
        raise SystemExit(f"draw: no candidate line in {args.unit}")
    listing = "\n".join(f"{index}" for index in range(len(lines))) + "\n"
    seed_source = subprocess.run(["bash", "-c", f"yes '{args.seed}-{args.unit}' | head -c 65536"],
                                 capture_output=True).stdout
    source_file = ROOT / "build" / "mutant-seed"
    source_file.parent.mkdir(exist_ok=True)
    source_file.write_bytes(seed_source)
    order = subprocess.run(["shuf", f"--random-source={source_file}"], input=listing,
                           capture_output=True, text=True, check=True).stdout.split()

    # Alternate control and data lines so that half of the draws are control logic
    wanted_control = args.first == "control"
    chosen = []
    pool = [lines[int(index)] for index in order]
    while len(chosen) < args.count and pool:
        match = next((entry for entry in pool
                      if bool(CONTROL.search(entry[2])) == wanted_control), pool[0])
        pool.remove(match)
        chosen.append(match)
        wanted_control = not wanted_control

    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    for file, number, text in chosen:
        new = next(result for op in OPERATORS if (result := apply_operator(text.strip(), op)))
        rows.append({"id": next_id, "unit": args.unit, "file": file, "line": number,
                     "kind": "control" if CONTROL.search(text) else "data",
                     "old": text.strip().split("//")[0].rstrip(), "new": new, "test": "",
                     "testdir": "", "top": "", "build": "", "args": "", "waiver": ""})
        print(f"[draw] mutant {next_id}: {file}:{number}")
        next_id += 1

    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
