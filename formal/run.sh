#!/bin/bash
# Run every SymbiYosys task; any result but PASS fails
set -uo pipefail
cd "$(dirname "$0")"
status=0
count=0
for sby_file in */*.sby; do
  [ -e "$sby_file" ] || continue
  count=$((count + 1))
  dir=$(dirname "$sby_file")
  name=$(basename "$sby_file" .sby)
  echo "[formal] $dir/$name"
  if (cd "$dir" && sby -f "$name.sby" > "../../build/formal-$name.log" 2>&1); then
    grep -h "DONE" "../build/formal-$name.log" | tail -1
  else
    echo "[formal] $dir/$name did not pass, see build/formal-$name.log"
    status=1
  fi
done
if [ "$count" -eq 0 ]; then
  echo "[formal] no proofs found"
  exit 1
fi
echo "formal: $((count - status)) tasks run, status $status"
exit $status
