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
  (
    cd "$dir" || exit 1
    start=$SECONDS
    sby -f "$name.sby" > "../../build/formal/$dir-$name.log" 2>&1
    status=$?
    echo "$((SECONDS - start))" > "../../build/formal/$dir-$name.time"
    exit "$status"
  ) &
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
  time_file="../build/formal/${names[$index]/\//-}.time"
  if wait "${pids[$index]}"; then
    passed=$((passed + 1))
    results=""
    while read -r task status; do
      cpu=$(grep -o "\[$task\] summary: Elapsed process time .*(\([0-9]*\))" "$log" | sed 's/.*(\([0-9]*\))$/\1/')
      results="$results${results:+, }$task $status (${cpu:-unknown} CPU s)"
    done < <(grep -ho '\[[a-z0-9_]*\] DONE ([A-Z]*' "$log" | sed 's/\[\(.*\)\] DONE (/\1 /')
    echo "[formal] ${names[$index]}: $results in $(cat "$time_file") s wall"
  else
    failed=$((failed + 1))
    echo "[formal] ${names[$index]} did not pass after $(cat "$time_file" 2>/dev/null) s, see build/formal/${names[$index]/\//-}.log"
  fi
done
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
