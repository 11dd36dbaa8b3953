#!/usr/bin/env bash
# ============================================================================
# synth_report.sh : Flip-flop and slack summary of make synth
# ============================================================================
#
# Usage: synth_report.sh SYNTHDIR YOSYSDIR TARGET
# SYNTHDIR is the output of synth.sh, YOSYSDIR that of syn/flop_stat.tcl
# (flops.txt, and status holding the exit code of the Yosys run). Writes
# SYNTHDIR/../summary.txt. Exits 1 if a figure is missing or unparsed, if
# either count is over TARGET, or if the estimated setup slack is negative.

set -u

if [ $# -ne 3 ]; then
  echo "usage: $0 SYNTHDIR YOSYSDIR TARGET" >&2
  exit 2
fi

synthdir=$1
yosysdir=$2
target=$3
summary=$(dirname "$synthdir")/summary.txt
status=0

for file in "$synthdir/flops.txt" "$synthdir/results.txt" "$synthdir/synth.log"; do
  if [ ! -s "$file" ]; then
    echo "synth report: $file is missing" | tee "$summary"
    exit 1
  fi
done

# ----------------------------------------------------------------------------
# Flip-flops by unit, gatesyn beside Yosys
# ----------------------------------------------------------------------------

yosys_flops=$yosysdir/flops.txt
yosys_status=$(cat "$yosysdir/status" 2> /dev/null || echo missing)
if [ "$yosys_status" != 0 ] || [ ! -s "$yosys_flops" ]; then
  yosys_flops=/dev/null
fi

{
  printf "%-24s %10s %10s\n" instance gatesyn yosys
  awk '
    FNR == 1 { file++; next }
    { count[file, $1] = $2; names[$1] = 1 }
    END {
      for (name in names) {
        if (name == "total") continue
        gate = ((1, name) in count) ? count[1, name] : "-"
        yosys = ((2, name) in count) ? count[2, name] : "-"
        printf "%-24s %10s %10s\n", name, gate, yosys | "sort"
      }
      close("sort")
      gate = ((1, "total") in count) ? count[1, "total"] : "-"
      yosys = ((2, "total") in count) ? count[2, "total"] : "-"
      printf "%-24s %10s %10s\n", "total", gate, yosys
    }' "$synthdir/flops.txt" "$yosys_flops"
} > "$summary"

gate_total=$(awk '$1 == "total" {print $2}' "$synthdir/flops.txt")
yosys_total=$(awk '$1 == "total" {print $2}' "$yosys_flops")

verdict() {
  local name=$1 value=$2
  if [ -z "$value" ]; then
    echo "$name: FAIL (no count)"
    status=1
  elif [ "$value" -le "$target" ]; then
    echo "$name: $value of at most $target, met"
  else
    echo "$name: $value of at most $target, MISSED"
    status=1
  fi
}
{
  echo
  verdict "flip-flops by the register record" "$gate_total"
  if [ "$yosys_status" != 0 ]; then
    echo "flip-flops by Yosys stat: FAIL (Yosys exit $yosys_status, see $yosysdir/yosys.log)"
    status=1
  else
    verdict "flip-flops by Yosys stat" "$yosys_total"
  fi
} >> "$summary"

# ----------------------------------------------------------------------------
# Setup slack at the slow corner
# ----------------------------------------------------------------------------

estimate=$(grep -o 'FLOW-040\].*' "$synthdir/synth.log" | head -1)
spare=$(echo "$estimate" | sed -n 's/.*met with \(-\{0,1\}[0-9.]*\) ps to spare.*/\1/p')
missed=$(echo "$estimate" | sed -n 's/.*missed by \([0-9.]*\) ps.*/\1/p')
ideal=$(awk '$1 == "worst" && $2 == "slack" {print $3}' "$synthdir/results.txt")
{
  echo
  if [ -n "$spare" ]; then
    echo "setup slack by the layout estimate: $spare ps, met"
  elif [ -n "$missed" ]; then
    echo "setup slack by the layout estimate: -$missed ps, MISSED"
    status=1
  else
    echo "setup slack by the layout estimate: FAIL (unparsed: ${estimate:-no FLOW-040 note})"
    status=1
  fi
  echo "setup slack with ideal clocks and fan-out wires: ${ideal:-none} ps"
} >> "$summary"

cat "$summary"
exit $status
