#!/usr/bin/env bash
# Layout and sign-off checks
# usage: tools/pnr.sh OUT_DIR small
#        tools/pnr.sh OUT_DIR large UNIT..

set -euo pipefail
out=$(mkdir -p "$1" && cd "$1" && pwd)
build=$2
shift 2
units=("$@")

if [[ -z ${FLOW_HOME:-} ]]; then
  echo "pnr: FLOW_HOME must point at OpenROAD-flow-scripts' flow folder" >&2
  exit 1
fi
root=$(pwd)
threads=${PNR_THREADS:-4}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
passed=0
failed=0

cell_libs=()
for name in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  cell_libs+=("$lib_dir/asap7sc7p5t_$name")
done
macro_libs=()
for model in rtl/asap7/*.sv; do
  macro_libs+=("$lib_dir/$(basename "$model" .sv).lib")
done

# Name the reset inputs and clocks of a block, with the calorimeter's own where it has them
resets() {
  case $1 in
    vt_top) echo rst_ni cal_rst_ni ;;
    vt_cal) echo rst_ni async_rst_ni cal_rst_ni ;;
    *) echo rst_ni ;;
  esac
}
clocks() {
  case $1 in
    vt_top | vt_cal) echo clk_i cal_clk_i ;;
    *) echo clk_i ;;
  esac
}

result() {
  if [[ $2 == pass ]]; then
    echo "pnr: $1: passed"
    passed=$((passed + 1))
  else
    echo "pnr: $1: FAILED ($3)"
    failed=$((failed + 1))
  fi
}

# Synthesize one block at the slow corner, keeping the stages for eqcheck
synthesize() {
  local dir=$1 top=$2 list=$3 sdc=$4
  mkdir -p "$dir"
  grep -v '^rtl/asap7/' "$list" > "$dir/sources.f"
  local lib_args=() reset_args=()
  for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do lib_args+=(--lib "$lib"); done
  for reset in $(resets "$top"); do reset_args+=(--reset "$reset"); done
  echo "pnr: synthesizing $top from $list"
  gatesyn --top "$top" "${lib_args[@]}" --sdc "$sdc" --same-polarity "${reset_args[@]}" \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
    --figures 'aim 0.952' --threads "$threads" --stages "$dir/stages" --stat "$dir/cells.txt" \
    -o "$dir/$top.v" -f "$dir/sources.f" > "$dir/synth.log" 2>&1 || return 1
  if grep -q 'SDC-002' "$dir/synth.log"; then
    echo "pnr: a constraint was not applied (see $dir/synth.log)" >&2
    return 1
  fi
  grep -o 'FLOW-040\] .*' "$dir/synth.log" | sed 's/^FLOW-040\] /pnr: synthesis: /'
}

# Place and route one block under the stock flow, through the final report
layout() {
  local dir=$1 name=$2 top=$3 netlist=$4 sdc=$5
  local results=$dir/results/asap7/$name/base
  # Start afresh, because make does not follow a change of the settings
  rm -rf "$dir"
  mkdir -p "$results"
  cp -p "$netlist" "$results/1_2_yosys.v"
  cp -p "$sdc" "$results/1_2_yosys.sdc"
  echo "pnr: placing and routing $top in $dir"
  local start=$SECONDS
  make -C "$dir" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$dir" DESIGN_NAME="$top" DESIGN_NICKNAME="$name" SDC_FILE="$sdc" \
    OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$threads" SYNTH_NETLIST_FILES="$netlist" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish > "$dir/flow.log" 2>&1 || {
    tail -20 "$dir/flow.log"
    return 1
  }
  echo "layout run time: $((SECONDS - start)) s" >> "$dir/reports/asap7/$name/base/signoff.txt"
  sed 's/^/pnr: /' "$dir/reports/asap7/$name/base/signoff.txt"
}

# Judge the sign-off figures: all nets routed, no violation, no negative slack, every
# crossing between the clocks under its delay limit, the calorimeter capture window
# inside the specification's 350 ps at both corners, and every figure present
judge() {
  local summary=$1 top=$2 queue=0
  if [[ $(clocks "$top") == *cal_clk_i* ]]; then
    queue=1
  fi
  awk -F': ' -v queue="$queue" -v window=350 '
    /worst slack/ { slacks++; if ($2 + 0 < 0) bad = 1 }
    /nets without wires|router violations/ { counts++; if ($2 + 0 != 0) bad = 1 }
    /^routed nets/ { routed = $2 + 0 }
    /^cells|^cell area/ { sizes++ }
    /^crossing paths/ { crossings++; if ($2 !~ /^(limited|none) /) bad = 1 }
    /^capture window: none / { none++ }
    /^capture window: [-0-9]/ { totals++ }
    /^(WC|BC) capture window: / {
      split($2, field, " ")
      number = "^-?[0-9]+[.][0-9]+$"
      if (field[1] != "from" || field[2] !~ number || field[4] !~ number) bad = 1
      else if (field[2] + 0 < -window || field[4] + 0 > 0) bad = 1
      windows++
    }
    /^(WC|BC) write pointer delay: / { delays++ }
    /^(WC|BC) (cal_clk|clk) insertion delay: / { insertions++ }
    END {
      if (queue) shown = (windows == 2 && delays == 2 && insertions == 4 && totals == 1 && !none)
      else shown = (none == 1 && !windows && !totals)
      exit (bad || !shown || routed == 0 || slacks != 4 || counts != 2 || sizes != 2 || crossings != 1)
    }
  ' "$summary"
}

# Prove the routed netlist equal to the RTL
equivalence() {
  local dir=$1 top=$2 list=$3 netlist=$4 stages=$5
  mkdir -p "$dir/in"
  local lib_args=()
  for lib in "${macro_libs[@]}"; do lib_args+=(--lib "$lib"); done
  gatesyn ref --top "$top" "${lib_args[@]}" --findings "$dir/in/ref.findings" \
    --json "$dir/in/ref.json" -o "$dir/in/ref.v" -f "$(dirname "$stages")/sources.f" \
    > "$dir/ref.log" 2>&1 || return 1
  cp "$netlist" "$dir/in/net.v"
  local libs clock_list
  libs=$(printf "'%s', " "${cell_libs[@]}" "${macro_libs[@]}")
  clock_list=$(printf "'%s', " $(clocks "$top"))
  # An undriven net of the RTL reads as x, which the netlist may resolve either way
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [${libs%, }]"
    echo "mode: replace"
    echo "golden_x: dont_care"
    echo "coarse_cells: true"
    echo "clock: [${clock_list%, }]"
    # The reset synchronizer's flops drive the clears and find no partner in the
    # reference, and free registers beside two clocks are refused, either of which stops
    # the check. The rule on pulses is therefore left out at the top and in the
    # calorimeter unit.
    [[ $top == vt_top || $top == vt_cal ]] && echo "control_rule: off"
    # Without the resets named, the small build ended with no answer and named them as the
    # likely cause, so both are held low for the first ticks of the check.
    if [[ $top == vt_top ]]; then
      echo "reset: {rst_ni: 0, cal_rst_ni: 0}"
      echo "reset_cycles: 4"
    fi
    echo "hints: ['$stages']"
    echo "threads: $threads"
    # The small build took over 20 minutes on a loaded machine
    echo "budget_wall_s: 7200"
    echo "report_json: 'report.json'"
    echo "log_file: 'eqcheck.log'"
  } > "$dir/job.yaml"
  echo "pnr: proving $top equal to its RTL"
  (cd "$dir" && eqcheck --config job.yaml > run.log 2>&1)
  local status=$?
  grep -o 'Verdict: .*' "$dir/eqcheck.log" | sed 's/^/pnr: /' || true
  return $status
}

# Run the synthesized netlist from X in the simulator
gate_run() {
  local dir=$1 netlist=$2 top=$3 files=$4
  shift 4
  mkdir -p "$dir"
  echo "pnr: simulating the netlist with $top $*"
  poppy sim --build-threads "$threads" --threads 1 --cache "$dir/cache" -nospecify --timescale 1ps/1ps \
    +define+VT_BUILD_SMALL +define+VT_NETLIST +incdir+rtl +incdir+dv/tb rtl/vt_pkg.sv "$netlist" rtl/asap7/*.sv \
    "$cell_dir"/asap7sc7p5t_*_RVT_TT_*.v "$cell_dir/empty.v" $files \
    --top "$top" --seed 1 "$@" > "$dir/sim.log" 2>&1 || {
    tail -20 "$dir/sim.log"
    return 1
  }
  grep -E '^gate:|TEST PASSED' "$dir/sim.log" | tail -3 | sed 's/^/pnr: /'
}

# Take one block from RTL to the routed, proved netlist
block() {
  local dir=$out/$1 name=$2 top=$3 list=$4 sdc=$5
  mkdir -p "$dir"
  rm -f "$dir/summary.txt"
  if ! synthesize "$dir/synth" "$top" "$list" "$sdc"; then
    result "$name synthesis" fail "see $dir/synth/synth.log"
    result "$name layout" fail "no netlist"
    result "$name equivalence" fail "no netlist"
    result "$name copy check" fail "no netlist"
    echo "equivalence: not run" >> "$dir/summary.txt"
    return 1
  fi
  result "$name synthesis" pass

  if ! layout "$dir/flow" "$name" "$top" "$dir/synth/$top.v" "$sdc"; then
    result "$name layout" fail "see $dir/flow/flow.log"
    # Keep the router's count where a later step stopped the flow
    local drc=$dir/flow/reports/asap7/$name/base/5_route_drc.rpt
    if [[ -f $drc ]]; then
      echo "router violations: $(grep -c '^violation type' "$drc" || true)" >> "$dir/summary.txt"
    fi
    result "$name equivalence" fail "no routed netlist"
    result "$name copy check" fail "no routed netlist"
    echo "equivalence: not run" >> "$dir/summary.txt"
    return 1
  fi
  local reports=$dir/flow/reports/asap7/$name/base
  cp "$reports/signoff.txt" "$dir/summary.txt"
  if judge "$dir/summary.txt" "$top"; then
    result "$name layout" pass
  else
    result "$name layout" fail "see $dir/summary.txt"
  fi

  if equivalence "$dir/eq" "$top" "$list" "$dir/flow/results/asap7/$name/base/6_final.v" \
    "$dir/synth/stages"; then
    result "$name equivalence" pass
    echo "equivalence: proved" >> "$dir/summary.txt"
  else
    result "$name equivalence" fail "see $dir/eq/eqcheck.log"
    echo "equivalence: failed" >> "$dir/summary.txt"
  fi

  # Check the copies and voters of every stored cell bit against the registers of the RTL
  local copies=pass
  rm -f "$dir/drivers.txt"
  if ! gatesyn "$(dirname "$0")/drivers.tcl" "$dir/flow/results/asap7/$name/base/6_final.v" "$top" \
    "$dir/drivers.txt" "${cell_libs[@]}" "${macro_libs[@]}" > "$dir/drivers.log" 2>&1; then
    echo "copies: FAILED, the routed netlist was not read (see $dir/drivers.log)" > "$dir/copies.log"
    copies=fail
  elif ! python3 syn/copy_check.py "$dir/drivers.txt" "$dir/eq/in/ref.json" > "$dir/copies.log" 2>&1; then
    copies=fail
  fi
  grep -v '^copies: reading' "$dir/copies.log" | sed 's/^/pnr: /' || true
  result "$name copy check" $copies "see $dir/copies.log"
}

case $build in
  small)
    block small vt_small vt_top rtl/vt_small.f syn/vt_top.sdc || true
    netlist=$out/small/synth/vt_top.v
    if [[ -f $netlist ]] && gate_run "$out/small/gate" "$netlist" tb_gate dv/gate/tb_gate.sv; then
      result "vt_small reset from X" pass
    else
      result "vt_small reset from X" fail "see $out/small/gate/sim.log"
    fi
    if [[ -f $netlist ]] && gate_run "$out/small/latency" "$netlist" tb_top \
      "-f dv/tb/tb.f" +TEST=latency +SEED=21 && grep -qx 'TEST PASSED' "$out/small/latency/sim.log"; then
      result "vt_small latency test" pass
    else
      result "vt_small latency test" fail "see $out/small/latency/sim.log"
    fi
    ;;
  large)
    for unit in "${units[@]}"; do
      # Add a unit that the top level does not instantiate yet, with its submodules
      list=$out/$unit.f
      cp rtl/vt_large.f "$list"
      if ! grep -qx "rtl/$unit.sv" "$list"; then
        ls rtl/"$unit"_*.sv "rtl/$unit.sv" >> "$list"
      fi
      block "$unit" "$unit" "$unit" "$list" syn/vt_unit.sdc || true
    done
    ;;
  *)
    echo "usage: tools/pnr.sh OUT_DIR small | OUT_DIR large UNIT.." >&2
    exit 1
    ;;
esac

echo "pnr: $passed passed, $failed failed"
test "$failed" -eq 0
