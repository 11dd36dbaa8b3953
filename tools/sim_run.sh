#!/usr/bin/env bash
# ============================================================================
# sim_run.sh : Compile and run one testbench in poppy
# ============================================================================
#
# Usage: sim_run.sh FILELIST TOP SEED LOG [+plusarg ...]
# Exits 0 only when poppy exits 0 and the log holds "TEST PASSED" and no
# line with ERROR or FATAL. With SIM_COMPILE_ONLY=1 the testbench is only
# compiled, and exit 0 means that it built. With SIM_CACHE=DIR the compile
# is kept in DIR and taken from there by later runs of the same testbench.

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

if ! command -v poppy > /dev/null; then
  echo "FATAL: poppy is not on PATH" | tee "$log" >&2
  exit 3
fi
if [ ! -f "$filelist" ]; then
  echo "FATAL: file list $filelist is missing" | tee "$log" >&2
  exit 3
fi

if [ "${SIM_COMPILE_ONLY:-0}" = 1 ]; then
  poppy sim -f "$filelist" --top "$top" --lint-only > "$log" 2>&1
  exit $?
fi

# A test that asks for a random start state gets the design's registers and
# memories filled from that seed (+random_init=N; the plusarg is passed on)
start_state=()
for word in "$@"; do
  case $word in
    +random_init=*)
      start_state=(--two-state="random:${word#+random_init=}" --two-state-module mhn_top)
      ;;
  esac
done

# poppy keys its cache on the options, not the seed or plusargs, and checks
# the sources against the kept image. The runner gives each testbench its own
# folder and lets one run fill it before the others start.
cache=()
if [ -n "${SIM_CACHE:-}" ]; then
  cache=(--cache "$SIM_CACHE")
fi

# One thread per run, because the test runner starts one run per core
poppy sim -f "$filelist" --top "$top" --seed "$seed" --threads 1 "${cache[@]}" \
  "${start_state[@]}" "$@" > "$log" 2>&1
status=$?

if [ $status -ne 0 ]; then
  exit $status
fi
if grep -q -E 'ERROR|FATAL' "$log"; then
  exit 1
fi
if ! grep -q 'TEST PASSED' "$log"; then
  exit 1
fi
exit 0
