#!/bin/bash
# Run every SymbiYosys task side by side; any result but PASS fails
set -uo pipefail
cd "$(dirname "$0")"
mkdir -p ../build/formal
pids=()
names=()
for sby_file in */*.sby; do
  [ -e "$sby_file" ] || continue
  dir=$(dirname "$sby_file")
  name=$(basename "$sby_file" .sby)
  echo "[formal] start $dir/$name"
  (cd "$dir" && exec sby -f "$name.sby" > "../../build/formal/$dir-$name.log" 2>&1) &
  pids+=($!)
  names+=("$dir/$name")
done
if [ "${#pids[@]}" -eq 0 ]; then
  echo "[formal] no proofs found"
  exit 1
fi
passed=0
failed=0
for index in "${!pids[@]}"; do
  log="../build/formal/${names[$index]/\//-}.log"
  if wait "${pids[$index]}"; then
    passed=$((passed + 1))
    echo "[formal] ${names[$index]}: $(grep -h 'DONE' "$log" | tail -1)"
  else
    failed=$((failed + 1))
    echo "[formal] ${names[$index]} did not pass, see build/formal/${names[$index]/\//-}.log"
  fi
done
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
