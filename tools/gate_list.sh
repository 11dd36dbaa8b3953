#!/usr/bin/env bash
# ============================================================================
# gate_list.sh : poppy file list of a netlist with ASAP7 cell models
# ============================================================================
#
# Usage: gate_list.sh NETLIST OUTLIST
# The gate-level testbenches of dv/gate read OUTLIST. The cells run as
# logic alone (-nospecify), and the macros are the models of rtl/macros.

set -u

if [ $# -ne 2 ]; then
  echo "usage: $0 NETLIST OUTLIST" >&2
  exit 2
fi
netlist=$1
models=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
[ -s "$netlist" ] || { echo "FATAL: no netlist $netlist, run make pnr first" >&2; exit 3; }
ls "$models"/asap7sc7p5t_*_RVT_TT_*.v > /dev/null 2>&1 \
  || { echo "FATAL: no ASAP7 cell models in $models" >&2; exit 3; }

mkdir -p "$(dirname "$2")"
{
  echo "-nospecify"
  ls "$models"/asap7sc7p5t_*_RVT_TT_*.v
  ls rtl/macros/*.sv
  echo "$netlist"
} > "$2"
