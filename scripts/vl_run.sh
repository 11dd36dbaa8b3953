#!/usr/bin/env bash
# ============================================================================
# vl_run.sh : Build and run one testbench in Verilator
# ============================================================================
#
# Usage: vl_run.sh FILELIST TOP SEED LOG [+plusarg ...]
# Same arguments and verdict as the simulator hook. COVERAGE=1 adds line,
# branch and user coverage, written to the build folder as coverage.dat.

set -u

if [ $# -lt 4 ]; then
  echo "usage: $0 FILELIST TOP SEED LOG [+plusarg ...]" >&2
  exit 2
fi

filelist=$1
top=$2
seed=$3
log=$4
shift 4

[ -f "$filelist" ] || { echo "FATAL: file list $filelist is missing" | tee "$log"; exit 3; }

build=build/verilator/$top
mkdir -p "$build"
coverage=()
if [ "${COVERAGE:-0}" = 1 ]; then
  coverage=(--coverage-line --coverage-user)
fi

# Warnings are lint's job; this build only has to run the testbench
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 \
  "${coverage[@]}" -f "$filelist" --top-module "$top" -Mdir "$build" \
  -j "$(nproc)" > "$log.build" 2>&1 || {
  cat "$log.build" > "$log"
  echo "FATAL: Verilator build failed" >> "$log"
  exit 1
}

# Seed 0 would let Verilator draw its own; the test list gives fixed ones
(cd "$build" && "./V$top" +verilator+seed+$((seed + 1)) +verilator+rand+reset+2 "$@") \
  > "$log" 2>&1
status=$?

[ $status -eq 0 ] || exit $status
grep -q -E 'ERROR|FATAL|%Error' "$log" && exit 1
grep -q 'TEST PASSED' "$log" || exit 1
exit 0
