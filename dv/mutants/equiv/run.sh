#!/bin/bash
# Prove a waived mutant equal to the original: run.sh ID EQY-FILE
set -euo pipefail
id=$1
config=$(realpath "$2")
root=$(realpath "$(dirname "$0")/../../..")
work=$root/build/equiv/$id
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
here=$(dirname "$config")
cp "$here/"gep_ram_*_box.sv "$work/"

# Copy the unit's files, then plant the mutant in the gate copy
unit=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' "$root/dv/mutants/mutants.tsv")
file=$(awk -F'\t' -v id="$id" '$1 == id {print $3}' "$root/dv/mutants/mutants.tsv")
cp "$root/rtl/common/gep_pkg.sv" "$root/rtl/$unit/"*.sv "$work/gold/"
cp "$work/gold/"*.sv "$work/gate/"
python3 - "$root" "$id" "$work/gate/$(basename "$file")" <<'PY'
import csv, sys
root, ident, target = sys.argv[1:]
row = next(r for r in csv.DictReader(open(f"{root}/dv/mutants/mutants.tsv"), delimiter="\t")
           if r["id"] == ident)
text = open(target).read()
if text.count(row["old"]) != 1:
    sys.exit(f"mutant {ident}: its line is not found exactly once")
open(target, "w").write(text.replace(row["old"], row["new"], 1))
PY
cp "$config" "$work/"
cd "$work"
echo "[equiv] mutant $id"
eqy -f "$(basename "$config")" > eqy.log 2>&1 || { tail -20 eqy.log; exit 1; }
echo "[equiv] mutant $id proved equivalent"
