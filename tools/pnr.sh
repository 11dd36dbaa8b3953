#!/usr/bin/env bash
# ============================================================================
# pnr.sh : Synthesis, layout, equivalence and gate reset check
# ============================================================================
#
# Usage: pnr.sh OUTDIR TOP FILELIST SDC CONFIG [DEFINE ...]
# Runs gatesyn, then OpenROAD-flow-scripts with laypnr as OPENROAD_EXE on
# that netlist, eqcheck of the routed netlist against the RTL and the gate
# reset check in poppy. Writes OUTDIR/summary.txt and exits 0 only if every
# step ran and passed. PNR_STEPS (default "synth flow eq gate") picks steps;
# PNR_GATE_TB names the reset testbench (default dv/gate/tb_mhn_gate.sv) and
# PNR_RESET the active-low reset input (default rst_n).

set -u

if [ $# -lt 5 ]; then
  echo "usage: $0 OUTDIR TOP FILELIST SDC CONFIG [DEFINE ...]" >&2
  exit 2
fi

outdir=$1
top=$2
filelist=$3
sdc=$4
config=$5
shift 5
defines=("$@")
here=$(cd "$(dirname "$0")" && pwd)
steps=${PNR_STEPS:-synth flow eq gate}
gate_tb=${PNR_GATE_TB:-dv/gate/tb_mhn_gate.sv}
flow_limit=${PNR_FLOW_LIMIT:-3600}
reset_port=${PNR_RESET:-rst_n}
jobs=$(nproc)

for program in gatesyn laypnr eqcheck poppy make; do
  command -v $program > /dev/null || { echo "FATAL: $program is not on PATH" >&2; exit 3; }
done
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FATAL: FLOW_HOME does not hold the flow's Makefile" >&2
  exit 3
fi
for file in "$filelist" "$sdc" "$config"; do
  [ -f "$file" ] || { echo "FATAL: $file is missing" >&2; exit 3; }
done

mkdir -p "$outdir"
outdir=$(cd "$outdir" && pwd)
sdc=$(cd "$(dirname "$sdc")" && pwd)/$(basename "$sdc")
config=$(cd "$(dirname "$config")" && pwd)/$(basename "$config")
summary=$outdir/summary.txt
status=0

record() {
  printf "%-28s %s\n" "$1" "$2" | tee -a "$summary"
}
fail() {
  record "$1" "FAIL ($2)"
  status=1
}
has_step() {
  [[ " $steps " == *" $1 "* ]]
}

: > "$summary"
record "design" "$top ${defines[*]}"

# ----------------------------------------------------------------------------
# File list: plain files, -f lists, +define+ and +incdir+
# ----------------------------------------------------------------------------

sources=()
expand() {
  local list=$1 word rest
  [ -f "$list" ] || { echo "FATAL: file list $list is missing" >&2; exit 3; }
  while read -r word rest; do
    case "$word" in
      "" | "#"* | "//"*) ;;
      -f) expand "$rest" ;;
      +define+*) IFS=+ read -ra parts <<< "${word#+define+}"; defines+=("${parts[@]}") ;;
      +incdir+*) echo "FATAL: include folders are not supported here" >&2; exit 3 ;;
      *) sources+=("$(cd "$(dirname "$word")" && pwd)/$(basename "$word")") ;;
    esac
  done < "$list"
}
expand "$filelist"
join() { local IFS=,; [ $# -eq 0 ] && echo - || echo "$*"; }

# ----------------------------------------------------------------------------
# Flow variables shared with synthesis
# ----------------------------------------------------------------------------

flow_args=(-f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" DESIGN_NAME="$top"
           WORK_HOME="$outdir/flow" FLOW_HOME="$FLOW_HOME" SDC_FILE="$sdc")
flow_variable() {
  make -s "${flow_args[@]}" "print-$1" 2> /dev/null | sed -n "s/^$1: //p"
}
libs=$(flow_variable WC_LIB_FILES)
dont_use=$(flow_variable DONT_USE_CELLS)
nickname=$(flow_variable DESIGN_NICKNAME)
if [ -z "$libs" ] || [ -z "$nickname" ]; then
  echo "FATAL: the flow gives no WC_LIB_FILES or DESIGN_NICKNAME for $config" >&2
  exit 3
fi
results=$outdir/flow/results/asap7/$nickname/base
reports=$outdir/flow/reports/asap7/$nickname/base
logs=$outdir/flow/logs/asap7/$nickname/base
netlist=$outdir/synth/$top.v

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

if has_step synth; then
  rm -rf "$outdir/synth"
  mkdir -p "$outdir/synth"
  gatesyn --run-record "$outdir/synth/run.json" "$here/pnr_synth.tcl" "$outdir/synth" "$top" \
    "$sdc" "$(join "${defines[@]}")" "$(join $dont_use)" "$(join $libs)" "${sources[@]}" \
    > "$outdir/synth/synth.log" 2>&1
  if [ $? -ne 0 ] || [ ! -s "$netlist" ]; then
    grep -E '^ERROR' "$outdir/synth/synth.log"
    fail synthesis "log $outdir/synth/synth.log"
    exit 1
  fi
  estimate=$(grep -o 'FLOW-040.*' "$outdir/synth/synth.log" | head -1)
  record synthesis "PASS"
  record "synthesis cells" "$(awk '$1 == "cells" {print $2}' "$outdir/synth/results.txt")"
  record "synthesis registers" "$(awk '$1 == "registers" {print $2}' "$outdir/synth/results.txt")"
  record "synthesis estimate" "${estimate:-none}"
fi

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

if has_step flow; then
  [ -s "$netlist" ] || { fail layout "no netlist $netlist"; exit 1; }
  rm -rf "$outdir/flow"
  mkdir -p "$outdir/flow"
  start=$(date +%s)
  timeout "$flow_limit" make "${flow_args[@]}" OPENROAD_EXE="$(command -v laypnr)" \
    SYNTH_NETLIST_FILES="$netlist" NUM_CORES="$jobs" finish > "$outdir/flow/flow.log" 2>&1
  flow_status=$?
  record "layout minutes" "$(( ($(date +%s) - start + 59) / 60 ))"
  if [ $flow_status -eq 124 ]; then
    fail layout "time limit of $flow_limit s, log $outdir/flow/flow.log"
  elif [ $flow_status -ne 0 ]; then
    tail -20 "$outdir/flow/flow.log"
    fail layout "exit $flow_status, log $outdir/flow/flow.log"
  else
    record layout "PASS"
  fi

  # Router DRC, from the last count of the detailed router and its report
  drc_report=$reports/5_route_drc.rpt
  drc_logged=$(grep -o 'Number of violations = [0-9]*' "$logs/5_2_route.log" 2> /dev/null \
    | tail -1 | grep -o '[0-9]*$')
  if [ ! -f "$drc_report" ] || [ -z "$drc_logged" ]; then
    fail "router drc" "no report $drc_report or no count in $logs/5_2_route.log"
  else
    drc_count=$(grep -c -i 'violation type' "$drc_report")
    record "router drc violations" "$drc_logged (report $drc_count)"
    if [ "$drc_count" -ne 0 ] || [ "$drc_logged" -ne 0 ]; then
      fail "router drc" "$drc_logged violations, see $drc_report"
    fi
  fi
  # Opens, dead ends and rings of the routed wires, by metal alone
  if [ -f "$results/6_final.odb" ]; then
    (cd "$outdir/flow" && PNR_CHECK_DB="$results/6_final.odb" laypnr -exit "$here/pnr_check.tcl" \
      > "$outdir/flow/wiring.log" 2>&1)
    faults=$(sed -n 's/^wiring faults: \([0-9]*\)$/\1/p' "$outdir/flow/wiring.log")
    if [ -z "$faults" ]; then
      fail "wiring" "no fault count, log $outdir/flow/wiring.log"
    else
      record "wiring faults" "$faults"
      [ "$faults" -eq 0 ] || fail "wiring" "$faults faults, log $outdir/flow/wiring.log"
    fi
  else
    fail "wiring" "no routed design $results/6_final.odb"
  fi

  # Slack at each corner after extraction
  corner_report=$reports/6_corner_slack.txt
  if [ -f "$corner_report" ]; then
    while read -r corner check worst total; do
      [ "$corner" = corner ] && continue
      record "$check slack $corner (ps)" "$worst (total $total)"
      if ! awk -v value="$worst" 'BEGIN { exit !(value + 0 >= 0 && value ~ /^-?[0-9.]+$/) }'; then
        fail "$check slack $corner" "$worst ps"
      fi
    done < "$corner_report"
    for corner in WC BC; do
      for check in setup hold; do
        grep -q "^$corner *$check " "$corner_report" || fail "$check slack $corner" "not reported"
      done
    done
  else
    fail "corner slack" "no report $corner_report"
  fi
fi

# ----------------------------------------------------------------------------
# Equivalence of the routed netlist and the RTL
# ----------------------------------------------------------------------------

# eqcheck refuses inputs in its working folder, so they lie one folder below
if has_step eq; then
  eqdir=$outdir/eq
  rm -rf "$eqdir"
  mkdir -p "$eqdir/in"
  lib_options=()
  for lib in $libs; do lib_options+=(--lib "$lib"); done
  define_options=()
  for name in "${defines[@]}"; do define_options+=(-D "$name"); done
  gatesyn ref --top "$top" "${lib_options[@]}" --empty-blackboxes "${define_options[@]}" \
    --findings "$eqdir/in/ref.findings" -o "$eqdir/in/ref.v" "${sources[@]}" \
    > "$eqdir/ref.log" 2>&1
  ref_status=$?
  if [ $ref_status -ne 0 ] || [ ! -s "$eqdir/in/ref.v" ]; then
    fail equivalence "reference not written, log $eqdir/ref.log"
  elif [ ! -s "$results/6_final.v" ]; then
    fail equivalence "no routed netlist $results/6_final.v"
  else
    cp "$results/6_final.v" "$eqdir/in/net.v"
    cp -r "$outdir/synth/stages" "$eqdir/in/stages"

    # Synthesis takes the reset to be on at power-up (FLOW-051), so both
    # designs start under reset here. Recovery and removal of the clear pins
    # are timed in layout, so a clock edge never meets the release of a clear
    # (race: hold). An x of the reference may take any value only where the
    # reader found one.
    #
    # ASAP7 flip-flops hold the complement of what synthesis stores in them,
    # so the synchronizer stage behind every clear has no partner of its own
    # polarity and the control rule cannot decide. The rule is off, and the
    # candidate's clocks and clears must instead be plain: clears only from
    # rst_n or from the end of the synchronizer, through buffers and inverters.
    golden_x=free
    if grep -q -E '^(x|undriven|full_case|parallel_case)[[:space:]]' "$eqdir/in/ref.findings"; then
      golden_x=dont_care
    fi
    lib_list=$(printf "'%s', " $libs)
    cat > "$eqdir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
race: hold
reset: {$reset_port: 0}
reset_cycles: 4
coarse_cells: true
control_rule: off
controls: plain
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${PNR_EQ_LIMIT:-1800}
threads: $jobs
report_json: report.json
log_file: eqcheck.log
trace_vcd: difference.vcd
JOB
    (cd "$eqdir" && eqcheck --config job.yaml > eqcheck.out 2>&1)
    eq_status=$?
    record "equivalence golden_x" "$golden_x"
    record "equivalence control rule" "off, controls plain"
    case $eq_status in
      0) record equivalence "PASS" ;;
      1) fail equivalence "not equivalent, see $eqdir/eqcheck.out" ;;
      2) fail equivalence "no answer, see $eqdir/eqcheck.out" ;;
      *) fail equivalence "exit $eq_status, see $eqdir/eqcheck.out" ;;
    esac
  fi
fi

# ----------------------------------------------------------------------------
# Reset from unknown state in the synthesized netlist
# ----------------------------------------------------------------------------

if has_step gate; then
  gatedir=$outdir/gate
  rm -rf "$gatedir"
  mkdir -p "$gatedir"
  root=$(pwd)
  models=$FLOW_HOME/platforms/asap7/verilog/stdcell
  if [ ! -f "$gate_tb" ]; then
    fail "gate reset" "no testbench $gate_tb"
  elif [ ! -s "$netlist" ]; then
    fail "gate reset" "no netlist $netlist"
  else
    {
      echo "-nospecify"
      for name in "${defines[@]}"; do echo "+define+$name"; done
      echo "$root/rtl/mhn_pkg.sv"
      echo "$root/rtl/mhn_flow_pkg.sv"
      echo "$root/rtl/mhn_if_pkg.sv"
      ls "$models"/asap7sc7p5t_*_RVT_TT_*.v
      ls "$root"/rtl/macros/*.sv
      echo "$netlist"
      echo "$root/$gate_tb"
    } > "$gatedir/gate.f"
    gate_top=$(basename "$gate_tb" .sv)
    if "$here/sim_run.sh" "$gatedir/gate.f" "$gate_top" 1 "$gatedir/sim.log"; then
      record "gate reset" "PASS"
    else
      grep -m 5 -E 'ERROR|FATAL|Error' "$gatedir/sim.log"
      fail "gate reset" "log $gatedir/sim.log"
    fi
  fi
fi

echo "summary: $summary"
exit $status
