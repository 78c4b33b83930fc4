#!/bin/bash
# Layout of one build with the router under the stock flow: pnr.sh VARIANT LLIDS BUILD
set -euo pipefail
variant=$1
llids=$2
build=$(realpath "$3")
root=$(realpath "$(dirname "$0")/..")
flow=${FLOW_HOME:-/opt/orfs/flow}
work=$build/pnr/$variant-$llids
netlist=$build/synth/$variant-$llids/gep_$variant.v

mkdir -p "$work"
cd "$work"
echo "[pnr] gep_$variant with $llids LLIDs in $work"
make -f "$flow/Makefile" \
  DESIGN_CONFIG="$root/syn/pnr/config.mk" \
  GEP_ROOT="$root" \
  DESIGN_NAME="gep_$variant" \
  FLOW_VARIANT="$variant-$llids" \
  OPENROAD_EXE=/usr/local/bin/laypnr \
  SYNTH_NETLIST_FILES="$netlist" \
  NUM_CORES="${NUM_CORES:-$(nproc)}" \
  WORK_HOME="$work" \
  finish
echo "[pnr] done, reports in $work/reports"
