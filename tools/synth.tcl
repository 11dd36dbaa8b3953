# ============================================================================
# synth.tcl : gatesyn synthesis of one top for ASAP7, slow corner
# ============================================================================
#
# Words: OUTDIR TOP SDC|- DEFINES|- INCDIRS|- FILE...
# DEFINES and INCDIRS are comma-separated. Without an SDC the clock period is
# the target of 2600 ps on every clock.

lassign $argv outdir top sdc defines incdirs
set sources [lrange $argv 5 end]

set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir  $platform/lib/NLDM

# ----------------------------------------------------------------------------
# Libraries: RVT cells at the slow corner, macros last
# ----------------------------------------------------------------------------

foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  fakeram7_256x256.lib
  fakeram7_256x34.lib
  fakeram7_128x64.lib
  fakeregfile_32x46.lib
} {
  read_liberty $lib_dir/$lib
}

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

set options [list -top $top]
if {$defines ne "-"} {
  foreach name [split $defines ","] { lappend options -define $name }
}
if {$incdirs ne "-"} {
  foreach folder [split $incdirs ","] { lappend options -include $folder }
}
read_rtl {*}$options {*}$sources

# Registers keep their polarity so that equivalence checks pair them
set_design_rules -same_polarity

if {$sdc ne "-"} {
  read_sdc $sdc
  synthesize
} else {
  synthesize -period 2600
}

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------

report_results > $outdir/results.txt
stat > $outdir/cells.txt
write_register_record $outdir/registers.tsv
write_netlist $outdir/$top.v
