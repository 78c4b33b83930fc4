#!/bin/bash
# Equivalence of a netlist with its RTL: eqcheck.sh TOP LLIDS NETLIST WORK
set -euo pipefail
top=$1
llids=$2
netlist=$(realpath "$3")
root=$(realpath "$(dirname "$0")/..")
mkdir -p "$4"
work=$(realpath "$4")
budget=${EQCHECK_BUDGET_S:-3000}
threads=${EQCHECK_THREADS:-$(nproc)}
lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM

# Read a build with its LLID count, or a unit with its defaults from the build that holds it
unit=${top#gep_}
if [ "$unit" = olt ] || [ "$unit" = onu ]; then
  filelist=$unit.f
  params=(-G LLIDS="$llids")
else
  filelist=olt.f
  grep -q "/$top.sv" "$root/rtl/olt.f" || filelist=onu.f
  params=()
fi

# List the slow-corner cells and the macros, as synthesis reads them
libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
  libs+=("$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*)")
done
for model in "$root"/rtl/macros/*.sv; do
  libs+=("$lib_dir/$(basename "$model" .sv).lib")
done
lib_args=()
lib_list=""
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
  lib_list+="${lib_list:+, }'$lib'"
done

# Write the reference with the macros left as library cells
echo "[eqcheck] reference of $top"
rm -rf "$work/ref" "$work/net"
mkdir -p "$work/ref" "$work/net"
(cd "$root/rtl" && gatesyn ref --top "$top" "${lib_args[@]}" -D GEP_MACROS=1 "${params[@]}" \
  -F "$filelist" -o "$work/ref/ref.v" --findings "$work/ref/findings.txt") > "$work/ref.log" 2>&1 \
  || { cat "$work/ref.log"; echo "[eqcheck] FAIL: no reference written"; exit 1; }
echo "[eqcheck] reference findings other than names:"
grep -v -E '^(wire|memory|module|file|box) ' "$work/ref/findings.txt" || echo "  none"

# Let an x of the RTL take any value where synthesis may pick one (parallel
# or full case, undriven net, read past the end of an array). Under free a
# read past the end needs an invariant on its index, and the search found
# none for gep_crypt within its budget.
golden_x=${EQCHECK_GOLDEN_X:-free}
if [ -z "${EQCHECK_GOLDEN_X:-}" ] && grep -q -E '^(parallel_case|full_case|undriven) |can pass the end' "$work/ref/findings.txt"; then
  golden_x=dont_care
fi
echo "[eqcheck] golden_x: $golden_x"

# Copy the netlist below the working folder, which the checker requires
cp "$netlist" "$work/net/$(basename "$netlist")"
# Drop the tap, filler and decap cells of a routed netlist, which have no function
physical=$(grep -o -E '\b(TAPCELL|FILLER|DECAP)[A-Za-z0-9]*_ASAP7_75t_R\b' "$netlist" | sort -u \
  | sed "s/.*/'&'/" | paste -sd, | sed 's/,/, /g' || true)
ignore_line=""
if [ -n "$physical" ]; then
  ignore_line="ignored_cells: [$physical]"
fi
hint_line=""
if [ -d "$work/synth/stages" ]; then
  hint_line="hints: ['synth/stages']"
fi

# List every clock; with two or more the pulse and crossing guards must be off
clocks=$(grep -o -E '^ *input (clk|pclk|gmii_rx_clk);' "$work/ref/ref.v" | sed -E "s/.*input ([a-z_]+);/'\1'/" | paste -sd, | sed 's/,/, /g' || true)
clock_line="clock: [$clocks]"
if [ "$(echo "$clocks" | tr ',' '\n' | wc -l)" -gt 1 ]; then
  clock_line="$clock_line
control_rule: off"
fi

# Name the resets, since a routed netlist may hold registers in another
# code that only a start from reset relates to the RTL
resets=$(grep -o -E '^ *input (rst_n|presetn|gmii_rx_rst_n);' "$work/ref/ref.v" | sed -E 's/.*input ([a-z_]+);/\1: 0/' | paste -sd, | sed 's/,/, /g' || true)
reset_line=""
if [ -n "$resets" ]; then
  reset_line="reset: {$resets}
reset_cycles: 4"
fi

# Write the job
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['ref/ref.v', 'ref/ref.v.boxes']
  - ['net/$(basename "$netlist")', 'ref/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
$clock_line
$reset_line
budget_wall_s: $budget
threads: $threads
report_json: 'report.json'
log_file: 'eqcheck.log'
$hint_line
$ignore_line
JOB

# Run in the real folder; only exit 0 is a pass
echo "[eqcheck] proving $netlist against the RTL, budget ${budget} s, $threads threads"
start=$(date +%s)
set +e
(cd "$work" && eqcheck --config job.yaml) > "$work/eqcheck.out" 2>&1
code=$?
set -e
seconds=$(( $(date +%s) - start ))
grep -E 'Verdict|Found difference' "$work/eqcheck.out" | tail -5 || true
if [ "$code" -eq 0 ]; then
  echo "[eqcheck] PASS $top in $seconds s"
else
  echo "[eqcheck] FAIL $top: exit $code after $seconds s, see $work/eqcheck.out"
fi
exit "$code"
