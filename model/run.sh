#!/bin/bash
# Model-check the MPCP registration protocol and the link pipeline.
# With --variants, also check that the weakened variants fail.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
build=${MODEL_BUILD:-$here/../build/mpcp/model}
mkdir -p "$build"

# Translate, compile and run one model; succeed only on a clean finish
check() {
  local name=$1 source=$2
  echo "[model] $name: rumur"
  rumur "$source" --output "$build/$name.c"
  echo "[model] $name: cc"
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
  echo "[model] $name: run"
  if timeout 300 "$build/$name" > "$build/$name.log" 2>&1 \
     && grep -q "No error found" "$build/$name.log"; then
    grep -E "states,|cover" "$build/$name.log" | sed "s/^/[model] $name: /"
    return 0
  fi
  grep -A2 "error trace for" "$build/$name.log" | sed "s/^/[model] $name: /" || true
  return 1
}

# Derive a variant with one edit, which must give a counterexample
expect_fail() {
  local name=$1 source=$2 edit=$3
  sed "$edit" "$source" > "$build/$name.m"
  if cmp -s "$source" "$build/$name.m"; then
    echo "[model] $name: the edit did not apply"
    return 1
  fi
  if check "$name" "$build/$name.m"; then
    echo "[model] $name: expected a counterexample, found none"
    return 1
  fi
  echo "[model] $name: counterexample found as expected"
}

status=0
check mpcp_reg "$here/mpcp_reg.m" || status=1
check mpcp_pipe "$here/mpcp_pipe.m" || status=1

if [ "${1:-}" = "--variants" ]; then
  expect_fail reg_short_quarantine "$here/mpcp_reg.m" \
    's/^  QUARANTINE: 2; .*/  QUARANTINE: 1;/' || status=1
  expect_fail reg_broadcast_restarts_timeout "$here/mpcp_reg.m" \
    's/^    case D_DGATE:$/    case D_DGATE:\n      if onu[o].state = O_REGISTERED then onu[o].silence := 0; endif;/' \
    || status=1
  for depth in 2 1 0; do
    expect_fail pipe_forward_$depth "$here/mpcp_pipe.m" \
      "s/^  FORWARD: 3; /  FORWARD: $depth; /" || status=1
  done
fi

if [ $status -eq 0 ]; then
  echo "[model] all models clean"
else
  echo "[model] FAILED"
fi
exit $status
