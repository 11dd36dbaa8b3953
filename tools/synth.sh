#!/usr/bin/env bash
# ============================================================================
# synth.sh : Run tools/synth.tcl and count flip-flops per instance
# ============================================================================
#
# Usage: synth.sh OUTDIR TOP FILELIST [SDC]
# Writes OUTDIR/flops.txt: flip-flops outside the macros by top-level
# instance, then the total.

set -u

if [ $# -lt 3 ]; then
  echo "usage: $0 OUTDIR TOP FILELIST [SDC]" >&2
  exit 2
fi

outdir=$1
top=$2
filelist=$3
sdc=${4:--}
here=$(cd "$(dirname "$0")" && pwd)

for program in gatesyn; do
  command -v $program > /dev/null || { echo "FATAL: $program is not on PATH" >&2; exit 3; }
done
if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7" ]; then
  echo "FATAL: FLOW_HOME does not hold platforms/asap7" >&2
  exit 3
fi

# File list: plain files, -f lists, +define+ and +incdir+
sources=()
defines=()
incdirs=()
expand() {
  local list=$1 word
  [ -f "$list" ] || { echo "FATAL: file list $list is missing" >&2; exit 3; }
  while read -r word rest; do
    case "$word" in
      "" | "#"* | "//"*) ;;
      -f) expand "$rest" ;;
      +define+*) IFS=+ read -ra parts <<< "${word#+define+}"; defines+=("${parts[@]}") ;;
      +incdir+*) IFS=+ read -ra parts <<< "${word#+incdir+}"; incdirs+=("${parts[@]}") ;;
      *) sources+=("$word") ;;
    esac
  done < "$list"
}
expand "$filelist"

join() { local IFS=,; [ $# -eq 0 ] && echo - || echo "$*"; }

mkdir -p "$outdir"
log="$outdir/synth.log"
gatesyn "$here/synth.tcl" "$outdir" "$top" "$sdc" "$(join "${defines[@]}")" \
  "$(join "${incdirs[@]}")" "${sources[@]}" > "$log" 2>&1
status=$?
if [ $status -ne 0 ]; then
  grep -E '^ERROR' "$log"
  echo "synth $top: FAIL (exit $status, log $log)"
  exit 1
fi
if [ ! -s "$outdir/registers.tsv" ]; then
  echo "synth $top: FAIL (no register record)"
  exit 1
fi

# One line per flip-flop cell; merged bits share a cell and are not counted
awk -F'\t' '
  /^#/ { next }
  $2 == "kept" || $2 == "copied" || $2 == "moved" || $2 == "made" {
    if (seen[$3]++) next
    split($3, path, ".")
    owner = (index($3, ".") > 0) ? path[1] : "(top)"
    count[owner]++
    total++
  }
  END {
    printf "%-32s %8s\n", "instance", "flops"
    for (owner in count) printf "%-32s %8d\n", owner, count[owner] | "sort"
    close("sort")
    printf "%-32s %8d\n", "total", total
  }' "$outdir/registers.tsv" > "$outdir/flops.txt"

cat "$outdir/results.txt"
cat "$outdir/flops.txt"
echo "synth $top: PASS"
