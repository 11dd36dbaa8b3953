# ============================================================================
# pnr_synth.tcl : gatesyn synthesis of the layout build
# ============================================================================

# Words: OUTDIR TOP SDC DEFINES|- DONT_USE|- LIBS FILE...
# DEFINES, DONT_USE and LIBS are separated by commas. LIBS are the flow's
# slow-corner files, the macros last, so the cells set the time unit.

lassign $argv outdir top sdc defines dont_use libs
set sources [lrange $argv 6 end]

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------

foreach lib [split $libs ","] {
  read_liberty $lib
}
if {$dont_use ne "-"} {
  set_dont_use [split $dont_use ","]
}

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

set options [list -top $top -empty_blackboxes]
if {$defines ne "-"} {
  foreach name [split $defines ","] { lappend options -define $name }
}
read_rtl {*}$options {*}$sources

# Registers keep their polarity so that the equivalence check pairs them
set_design_rules -same_polarity

read_sdc $sdc
synthesize -stages $outdir/stages

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------

report_results > $outdir/results.txt
report_checks -path_count 20 -format end > $outdir/endpoints.txt
stat > $outdir/cells.txt
write_register_record $outdir/registers.tsv
write_netlist $outdir/$top.v
