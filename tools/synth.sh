#!/usr/bin/env bash
# Synthesis at the ASAP7 slow corner
# usage: tools/synth.sh OUT_DIR TOP FILE_LIST SDC

set -euo pipefail
out=$1
top=$2
list=$3
sdc=$4

if [[ -z ${FLOW_HOME:-} ]]; then
  echo "synth: FLOW_HOME must point at OpenROAD-flow-scripts' flow folder" >&2
  exit 1
fi
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out"

# Take the macro models out; their Liberty views stand in for them
grep -v '^rtl/asap7/' "$list" > "$out/sources.f"
libs=()
for name in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$name")
done
for model in $(grep '^rtl/asap7/' "$list"); do
  libs+=("$lib_dir/$(basename "$model" .sv).lib")
done

# Synthesize
echo "synth: $top from $list, $(grep -c '\.sv$' "$out/sources.f") files"
lib_args=()
for lib in "${libs[@]}"; do lib_args+=(--lib "$lib"); done
gatesyn --top "$top" "${lib_args[@]}" --sdc "$sdc" --same-polarity --reset rst_ni \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --threads 2 --stat "$out/cells.txt" -o "$out/$top.v" -f "$out/sources.f" 2>&1 |
  tee "$out/synth.log"

# Refuse constraints that were dropped
if grep -q 'SDC-002' "$out/synth.log"; then
  echo "synth: a constraint was not applied (see $out/synth.log)" >&2
  exit 1
fi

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

# Report
cells=$(awk '/ cells$/ {print $1; exit}' "$out/cells.txt")
area=$(awk '/Chip area for module/ {print $NF; exit}' "$out/cells.txt")
{
  echo "top: $top"
  echo "cells: $cells"
  echo "area: $area um2"
  awk '/^worst slack/ {print (++n == 1 ? "worst setup slack (ps, no wires): " : "worst hold slack (ps, no wires): ") $NF}' \
    "$out/timing.txt"
  grep -o 'FLOW-040\] .*' "$out/synth.log" | sed 's/^FLOW-040\] /synthesis estimate: /'
} | tee "$out/summary.txt"
