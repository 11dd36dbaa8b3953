# ============================================================================
# final_report.tcl : Routing state and slack at each corner
# ============================================================================

set channel [open $::env(REPORTS_DIR)/6_signoff.txt w]

# Routing
puts $channel [format "%-8s %s" routed [expr {[design_is_routed] ? "yes" : "no"}]]

# Slack after extraction
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set worst [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $channel [format "%-8s %-8s %-6s %12.2f %12.2f" slack $corner $check $worst $total]
  }
}

close $channel
