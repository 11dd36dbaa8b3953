#!/usr/bin/env bash
# ============================================================================
# eq.sh : eqcheck of the routed netlist against the RTL
# ============================================================================
#
# Usage: eq.sh OUTDIR FILELIST CONFIG
# Reads the netlist and synthesis hints that pnr.sh left in OUTDIR. Exits 0
# only on a proof. EQ_CONTROL_RULE=on runs the check with the control rule.

set -u

if [ $# -ne 3 ]; then
  echo "usage: $0 OUTDIR FILELIST CONFIG" >&2
  exit 2
fi
for program in gatesyn eqcheck make; do
  command -v $program > /dev/null || { echo "FATAL: $program is not on PATH" >&2; exit 3; }
done
[ -f "${FLOW_HOME:-}/Makefile" ] || { echo "FATAL: FLOW_HOME holds no Makefile" >&2; exit 3; }

outdir=$(cd "$1" && pwd) || exit 3
filelist=$2
config=$(cd "$(dirname "$3")" && pwd)/$(basename "$3")
control_rule=${EQ_CONTROL_RULE:-off}
threads=${EQ_THREADS:-4}
variable() {
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$outdir/flow" \
    "print-$1" 2> /dev/null | sed -n "s/^$1: //p"
}
top=$(variable DESIGN_NAME)
libs=$(variable WC_LIB_FILES)
netlist=$(variable RESULTS_DIR)/6_final.v
stages=$outdir/synth/stages
for input in "$netlist" "$stages"; do
  [ -e "$input" ] || { echo "FATAL: $input is missing, run pnr.sh first" >&2; exit 3; }
done

# ----------------------------------------------------------------------------
# Reference and job
# ----------------------------------------------------------------------------

# eqcheck refuses inputs in its working folder, so they lie one folder below
eqdir=$outdir/eq-control-$control_rule
rm -rf "$eqdir"
mkdir -p "$eqdir/in"
options=()
for lib in $libs; do options+=(--lib "$lib"); done
for name in $(variable VERILOG_DEFINES | sed 's/-D *//g'); do options+=(-D "$name"); done
if ! gatesyn ref --top "$top" "${options[@]}" --empty-blackboxes -f "$filelist" \
    --findings "$eqdir/in/ref.findings" -o "$eqdir/in/ref.v" > "$eqdir/ref.log" 2>&1 \
    || [ ! -s "$eqdir/in/ref.v" ]; then
  echo "equivalence: FAIL, no reference, log $eqdir/ref.log"
  exit 1
fi
cp "$netlist" "$eqdir/in/net.v"
cp -r "$stages" "$eqdir/in/stages"

# An x of the reference may take any value only where the reader found one
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case)[[:space:]]' "$eqdir/in/ref.findings"; then
  golden_x=dont_care
fi

# The ASAP7 flip-flops hold the complement of their register. With the rule
# on, the check is told so (polarity: either); with it off, the clocks and
# clears of both designs must be plain.
if [ "$control_rule" = on ]; then
  golden_x=free
  controls="control_rule: on
registers: paired
polarity: either
controls: plain"
else
  controls="control_rule: off
controls: plain"
fi

cat > "$eqdir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(printf "'%s', " $libs | sed 's/, $//')]
mode: replace
golden_x: $golden_x
race: hold
reset: {rst_n: 0}
reset_cycles: 4
coarse_cells: true
$controls
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${EQ_LIMIT:-3600}
threads: $threads
report_json: report.json
log_file: eqcheck.log
trace_vcd: difference.vcd
JOB

# ----------------------------------------------------------------------------
# Check
# ----------------------------------------------------------------------------

start=$(date +%s)
(cd "$eqdir" && eqcheck --config job.yaml > eqcheck.out 2>&1)
status=$?
elapsed=$(( $(date +%s) - start ))
case $status in
  0) result=PASS ;;
  1) result="FAIL, not equivalent" ;;
  2) result="FAIL, no answer" ;;
  *) result="FAIL, exit $status" ;;
esac

# The macros are boxes of the reference, compared at their pins only
boxes=$(grep -o 'boxes, compared at their pins alone: [0-9]*' "$eqdir/eqcheck.out" | head -1 \
  | sed 's/.*: //')
echo "equivalence (control rule $control_rule, golden_x $golden_x): $result after $elapsed s," \
  "macros compared at their pins: ${boxes:-not reported}, log $eqdir/eqcheck.out"
[ $status -eq 0 ]
