#!/usr/bin/env bash
# ============================================================================
# pnr.sh : gatesyn and laypnr under the stock layout flow
# ============================================================================
#
# Usage: pnr.sh OUTDIR FILELIST CONFIG
# The top, SDC, defines, libraries and cores are read from CONFIG. Exits 0
# only when synthesis and the flow ran and the layout report check passed.

set -u

if [ $# -ne 3 ]; then
  echo "usage: $0 OUTDIR FILELIST CONFIG" >&2
  exit 2
fi
for program in gatesyn laypnr make python3; do
  command -v $program > /dev/null || { echo "FATAL: $program is not on PATH" >&2; exit 3; }
done
[ -f "${FLOW_HOME:-}/Makefile" ] || { echo "FATAL: FLOW_HOME holds no Makefile" >&2; exit 3; }
[ -f "$2" ] && [ -f "$3" ] || { echo "FATAL: $2 or $3 is missing" >&2; exit 3; }

here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$1/synth"
outdir=$(cd "$1" && pwd)
filelist=$2
config=$(cd "$(dirname "$3")" && pwd)/$(basename "$3")

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$outdir/flow"
      OPENROAD_EXE="$(command -v laypnr)")
variable() {
  "${flow[@]}" -s "print-$1" 2> /dev/null | sed -n "s/^$1: //p"
}
join() { local IFS=,; [ $# -eq 0 ] && echo - || echo "$*"; }

# File list: plain files and -f lists
sources=()
expand() {
  local word rest
  [ -f "$1" ] || { echo "FATAL: file list $1 is missing" >&2; exit 3; }
  while read -r word rest; do
    case "$word" in
      "" | "#"* | "//"*) ;;
      -f) expand "$rest" ;;
      +*) echo "FATAL: $word in $1, defines belong in the config" >&2; exit 3 ;;
      *) sources+=("$(cd "$(dirname "$word")" && pwd)/$(basename "$word")") ;;
    esac
  done < "$1"
}
expand "$filelist"

top=$(variable DESIGN_NAME)
sdc=$(variable SDC_FILE)
reports=$(variable REPORTS_DIR)
defines=$(variable VERILOG_DEFINES | sed 's/-D *//g')
if [ -z "$top" ] || [ ! -f "$sdc" ] || [ -z "$reports" ]; then
  echo "FATAL: $config gives no DESIGN_NAME, SDC_FILE or REPORTS_DIR" >&2
  exit 3
fi

# ----------------------------------------------------------------------------
# Synthesis against the slow corner of the flow
# ----------------------------------------------------------------------------

netlist=$outdir/synth/$top.v
flow+=(SYNTH_NETLIST_FILES="$netlist")
rm -rf "$outdir/synth" "$outdir/flow"
mkdir -p "$outdir/synth" "$outdir/flow"
start=$(date +%s)
gatesyn "$here/pnr_synth.tcl" "$outdir/synth" "$top" "$sdc" "$(join $defines)" \
  "$(join $(variable DONT_USE_CELLS))" "$(join $(variable WC_LIB_FILES))" "${sources[@]}" \
  > "$outdir/synth/synth.log" 2>&1
if [ $? -ne 0 ] || [ ! -s "$netlist" ]; then
  grep -E '^ERROR' "$outdir/synth/synth.log"
  echo "synthesis: FAIL, log $outdir/synth/synth.log"
  exit 1
fi
echo "synthesis: $(( $(date +%s) - start )) s, $(grep -E '^(cells|registers) ' "$outdir/synth/results.txt" | xargs)"

# ----------------------------------------------------------------------------
# Layout, then the report check
# ----------------------------------------------------------------------------

start=$(date +%s)
"${flow[@]}" finish > "$outdir/flow/flow.log" 2>&1
flow_status=$?
echo "layout: exit $flow_status after $(( $(date +%s) - start )) s, log $outdir/flow/flow.log"

python3 "$here/../syn/check_layout.py" --reports "$reports" --corners "$(variable CORNERS)" \
  --summary "$outdir/summary.txt"
check_status=$?
[ $flow_status -eq 0 ] && [ $check_status -eq 0 ]
