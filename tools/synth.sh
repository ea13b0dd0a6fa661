#!/usr/bin/env bash
# Synthesis at the ASAP7 slow corner
# usage: tools/synth.sh OUT_DIR TOP FILE_LIST SDC UNIT_SDC UNIT..

set -euo pipefail
out=$1
top=$2
list=$3
sdc=$4
unit_sdc=$5
shift 5
units=("$@")

if [[ -z ${FLOW_HOME:-} ]]; then
  echo "synth: FLOW_HOME must point at OpenROAD-flow-scripts' flow folder" >&2
  exit 1
fi
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
threads=${SYNTH_THREADS:-4}
script=$(dirname "$0")/synth.tcl
rm -rf "$out"
mkdir -p "$out"

# Take the macro models out; their Liberty views stand in for them
grep -v '^rtl/asap7/' "$list" > "$out/sources.f"
libs=()
for name in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$name")
done
macro_args=()
for model in $(grep '^rtl/asap7/' "$list"); do
  libs+=("$lib_dir/$(basename "$model" .sv).lib")
  macro_args+=(--lib "$lib_dir/$(basename "$model" .sv).lib")
done
copies_failed=0

# Name the reset inputs of a block, with the calorimeter's own where it has them
resets() {
  case $1 in
    vt_top) echo rst_ni cal_rst_ni ;;
    vt_cal) echo rst_ni async_rst_ni cal_rst_ni ;;
    *) echo rst_ni ;;
  esac
}

# Synthesize one block, refusing constraints that were dropped
synthesize() {
  local dir=$1 block=$2 constraints=$3
  mkdir -p "$dir"
  gatesyn "$script" "$dir" "$block" "$out/sources.f" "$constraints" "$threads" "$(resets "$block")" \
    "${libs[@]}" > "$dir/synth.log" 2>&1 || { tail -20 "$dir/synth.log"; return 1; }
  if grep -q 'SDC-002' "$dir/synth.log"; then
    echo "synth: a constraint was not applied (see $dir/synth.log)" >&2
    return 1
  fi
}

# Check the copies and voters of every stored cell bit against the registers of the RTL
check_copies() {
  local dir=$1 block=$2 status=passed
  rm -f "$dir/drivers.txt"
  if ! gatesyn ref --top "$block" "${macro_args[@]}" --json "$dir/ref.json" -o "$dir/ref.v" \
    -f "$out/sources.f" > "$dir/ref.log" 2>&1; then
    echo "copies: FAILED, no reference of the RTL (see $dir/ref.log)" > "$dir/copies.log"
    status=FAILED
  elif ! gatesyn "$(dirname "$0")/drivers.tcl" "$dir/$block.v" "$block" "$dir/drivers.txt" \
    "${libs[@]}" > "$dir/drivers.log" 2>&1; then
    echo "copies: FAILED, the netlist was not read (see $dir/drivers.log)" > "$dir/copies.log"
    status=FAILED
  elif ! python3 syn/copy_check.py "$dir/drivers.txt" "$dir/ref.json" > "$dir/copies.log" 2>&1; then
    status=FAILED
  fi
  grep -v '^copies: reading' "$dir/copies.log" | sed "s/^/synth: $block /" || true
  printf '%-8s %-7s %s\n' "$block" "$status" \
    "$(sed -n 's/^copies: \([0-9]\)/\1/p' "$dir/copies.log")" >> "$out/copies.txt"
  [[ $status == passed ]] || copies_failed=1
}

# Worst estimated path of a block, as one line of unit, slack, start and end. A path under
# a delay limit between clocks ends with a note after its slack, so the slack is found by
# name, and a line without one leaves the figure out.
worst_path() {
  awk -v block="$1" '/^Path from / {
      if (!match($0, /slack -?[0-9.]+/)) { unread = 1; next }
      slack = substr($0, RSTART + 6, RLENGTH - 6); sub(/:$/, "", $5)
      if (worst == "" || slack + 0 < worst + 0) { worst = slack; path = $3 " -> " $5 }
    }
    END { if (worst != "" && !unread) printf "%-8s %8.1f  %s\n", block, worst, path }' "$2"
}

# Synthesize the whole build
echo "synth: $top from $list, $(grep -c '\.sv$' "$out/sources.f") files"
synthesize "$out" "$top" "$sdc"
: > "$out/copies.txt"
check_copies "$out" "$top"
grep -o 'FLOW-04[0-2]\] .*' "$out/synth.log" | sed 's/^/synth: /'

# Synthesize every unit alone under the unit constraints, for its own estimated paths
: > "$out/paths.txt"
for unit in "${units[@]}"; do
  echo "synth: $unit alone"
  synthesize "$out/units/$unit" "$unit" "$unit_sdc"
  check_copies "$out/units/$unit" "$unit"
  worst_path "$unit" "$out/units/$unit/estimate.txt" >> "$out/paths.txt"
done
sort -k2,2g -o "$out/paths.txt" "$out/paths.txt"

# Time the netlist with OpenSTA, no wires. Recovery and removal are left out because
# the reset net is not buffered before placement.
{
  echo "set sta_recovery_removal_checks_enabled 0"
  for lib in "${libs[@]}"; do echo "read_liberty $lib"; done
  echo "read_verilog $out/$top.v"
  echo "link_design $top"
  echo "read_sdc $sdc"
  echo "report_checks -path_delay max -digits 1"
  echo "report_worst_slack -max -digits 1"
  echo "report_worst_slack -min -digits 1"
} > "$out/timing.tcl"
sta -no_splash -exit "$out/timing.tcl" > "$out/timing.txt" 2>&1

# Report, failing on any missing figure
figure() { awk -v key="$1" '$1 == key {print $2; exit}' "$out/results.txt"; }
setup=$(awk '/^worst slack/ {print $NF; exit}' "$out/timing.txt")
hold=$(awk '/^worst slack/ && ++n == 2 {print $NF}' "$out/timing.txt")
estimate=$(grep -o 'FLOW-040\] .*' "$out/synth.log" | sed 's/^FLOW-040\] //')
{
  echo "top: $top"
  echo "cells: $(figure cells)"
  echo "registers: $(figure registers)"
  echo "area: $(figure area) um2"
  echo "worst setup slack (ps, no wires): $setup"
  echo "worst hold slack (ps, no wires): $hold"
  echo "synthesis estimate: $estimate"
  worst_path "$top" "$out/estimate.txt" | sed 's/^/worst estimated path: /'
  echo "worst estimated path of each unit alone (ps):"
  cat "$out/paths.txt"
  echo "copy check of each block:"
  cat "$out/copies.txt"
} | tee "$out/summary.txt"
if [[ -z $(figure cells) || -z $(figure registers) || -z $(figure area) || -z $setup || -z $hold ||
  -z $estimate || $(wc -l < "$out/paths.txt") -ne ${#units[@]} ||
  $(wc -l < "$out/copies.txt") -ne $((${#units[@]} + 1)) ]]; then
  echo "synth: a figure is missing from the reports" >&2
  exit 1
fi
if ((copies_failed)); then
  echo "synth: the copy check failed (see copies.log of each block)" >&2
  exit 1
fi
