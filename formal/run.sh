#!/bin/bash
# Run every SymbiYosys file side by side, each with its tasks in parallel; any result but PASS fails
set -uo pipefail
cd "$(dirname "$0")"
mkdir -p ../build/formal
rm -f ../build/formal/*.status
pids=()
files=()
# Run at most FORMAL_JOBS tasks at once where it is set, else every task at once
limit=${FORMAL_JOBS:-0}
sby_jobs=()
[ "$limit" -gt 0 ] && sby_jobs=(-j "$limit")
# One process per file, because the tasks of a file share one status database
for sby_file in */*.sby; do
  [ -e "$sby_file" ] || continue
  while [ "$limit" -gt 0 ] && [ "$(jobs -pr | wc -l)" -ge "$limit" ]; do
    wait -n
  done
  dir=$(dirname "$sby_file")
  name=$(basename "$sby_file" .sby)
  log="../build/formal/$dir-$name.log"
  echo "[formal] start $dir/$name"
  (
    cd "$dir" || exit 1
    start=$SECONDS
    sby "${sby_jobs[@]}" -f "$name.sby" > "../$log" 2>&1
    status=$?
    echo "$((SECONDS - start))" > "../$log.time"
    echo "$status" > "../$log.status"
    exit "$status"
  ) &
  pids+=($!)
  files+=("$sby_file")
done
if [ "${#pids[@]}" -eq 0 ]; then
  echo "[formal] no proofs found"
  exit 1
fi

# Report every task of every file
passed=0
failed=0
for index in "${!pids[@]}"; do
  sby_file=${files[$index]}
  dir=$(dirname "$sby_file")
  name=$(basename "$sby_file" .sby)
  log="../build/formal/$dir-$name.log"
  wait "${pids[$index]}" 2> /dev/null
  file_status=$(cat "$log.status" 2> /dev/null || echo missing)
  before=$failed
  tasks=$(cd "$dir" && sby --dumptasks "$name.sby")
  for task in ${tasks:--}; do
    [ "$task" = - ] && task=""
    workdir="$dir/$name${task:+_$task}"
    label="$dir/$name${task:+ $task}"
    result=$(cut -d' ' -f1 "$workdir/status" 2>/dev/null || echo MISSING)
    cpu=$(grep -o 'Elapsed process time .*(\([0-9]*\))' "$workdir/logfile.txt" 2>/dev/null \
      | sed 's/.*(\([0-9]*\))$/\1/' | tail -n 1)
    expect=$(grep -E "^${task:+$task: }expect +fail" "$sby_file" > /dev/null && echo FAIL || echo PASS)
    if [ "$result" = "$expect" ]; then
      passed=$((passed + 1))
      [ "$expect" = FAIL ] && result="FAIL as expected"
      echo "[formal] $label: $result, ${cpu:-unknown} s CPU"
    else
      failed=$((failed + 1))
      echo "[formal] $label did not pass ($result), see $workdir/logfile.txt"
    fi
  done
  if [ "$file_status" != 0 ] && [ "$failed" -eq "$before" ]; then
    failed=$((failed + 1))
    echo "[formal] $dir/$name exited $file_status, see build/formal/${log#../build/formal/}"
  fi
  echo "[formal] $dir/$name took $(cat "$log.time" 2>/dev/null) s wall"
done
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
