# ============================================================================
# pnr_check.tcl : laypnr wiring check of a routed design
# ============================================================================

# Run as: laypnr -exit pnr_check.tcl, with the .odb in PNR_CHECK_DB

read_db $::env(PNR_CHECK_DB)
set faults [check_wiring -verbose]
puts "wiring faults: $faults"
