#!/bin/bash
# Run every SymbiYosys task side by side; any result but PASS fails
set -uo pipefail
cd "$(dirname "$0")"
mkdir -p ../build/formal
pids=()
names=()
logs=()
for sby_file in */*.sby; do
  [ -e "$sby_file" ] || continue
  dir=$(dirname "$sby_file")
  name=$(basename "$sby_file" .sby)
  tasks=$(cd "$dir" && sby --dumptasks "$name.sby")
  for task in ${tasks:--}; do
    [ "$task" = - ] && task=""
    label="$dir/$name${task:+ $task}"
    log="../build/formal/$dir-$name${task:+-$task}.log"
    echo "[formal] start $label"
    # Run each task in its own process, so that its CPU time is its own
    (
      cd "$dir" || exit 1
      start=$SECONDS
      sby -f "$name.sby" $task > "../$log" 2>&1
      status=$?
      echo "$((SECONDS - start))" > "../$log.time"
      exit "$status"
    ) &
    pids+=($!)
    names+=("$label")
    logs+=("$log")
  done
done
if [ "${#pids[@]}" -eq 0 ]; then
  echo "[formal] no proofs found"
  exit 1
fi
passed=0
failed=0
for index in "${!pids[@]}"; do
  log="${logs[$index]}"
  if wait "${pids[$index]}"; then
    passed=$((passed + 1))
    wall=$(cat "$log.time")
    cpu=$(grep -o 'Elapsed process time .*(\([0-9]*\))' "$log" | sed 's/.*(\([0-9]*\))$/\1/')
    status=$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | sed 's/DONE (//')
    # A task that passed with FAIL carries "expect fail"
    [ "$status" = FAIL ] && status="FAIL as expected"
    echo "[formal] ${names[$index]}: $status in $wall s wall, ${cpu:-unknown} s CPU"
  else
    failed=$((failed + 1))
    echo "[formal] ${names[$index]} did not pass after $(cat "$log.time" 2>/dev/null) s, see build/formal/${log#../build/formal/}"
  fi
done
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
