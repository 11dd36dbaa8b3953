# ============================================================================
# corner_slack.tcl : Worst setup and hold slack at each corner
# ============================================================================

set channel [open $::env(REPORTS_DIR)/6_corner_slack.txt w]
puts $channel [format "%-8s %-6s %12s %12s" corner check worst total]
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set worst [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $channel [format "%-8s %-6s %12.2f %12.2f" $corner $check $worst $total]
  }
}
close $channel
