#!/usr/bin/env bash
# ============================================================================
# elab.sh : Elaborate a design in gatesyn lint with the chip rules
# ============================================================================
#
# Usage: elab.sh OUTDIR TOP FILELIST [-D NAME ...]
# Refuses latches, combinational loops, undriven and multiply driven nets.
# Modules that declare only ports (the RAM macros under SYNTHESIS) are black
# boxes.

set -u

if [ $# -lt 3 ]; then
  echo "usage: $0 OUTDIR TOP FILELIST [-D NAME ...]" >&2
  exit 2
fi

outdir=$1
top=$2
filelist=$3
shift 3

if ! command -v gatesyn > /dev/null; then
  echo "FATAL: gatesyn is not on PATH" >&2
  exit 3
fi
if [ ! -f "$filelist" ]; then
  echo "FATAL: file list $filelist is missing" >&2
  exit 3
fi

mkdir -p "$outdir"
log="$outdir/elab_$top.log"

gatesyn --run-record "$outdir/elab_$top.run.json" lint --top "$top" --rules chip --no-latches \
  --empty-blackboxes --lists "$outdir/${top}_" -f "$filelist" "$@" > "$log" 2>&1
status=$?

grep -E '^(ERROR|Warning)' "$log"
if [ $status -ne 0 ]; then
  echo "elab $top: FAIL (exit $status, log $log)"
  exit 1
fi
echo "elab $top: PASS"
