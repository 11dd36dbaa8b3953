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

# Worst path from an input port and to an output port
set port_groups [list inputs -from [all_inputs -no_clocks] outputs -to [all_outputs]]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    foreach {group side ports} $port_groups {
      set worst ""
      foreach path [find_timing_paths $side $ports -path_delay $delay -corner $corner \
                      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack] {
        set slack [get_property $path slack]
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
          set start [get_full_name [get_property $path startpoint]]
          set end [get_full_name [get_property $path endpoint]]
        }
      }
      if {$worst eq ""} {
        puts $channel [format "%-8s %-8s %-6s %-8s none" port $corner $check $group]
      } else {
        puts $channel [format "%-8s %-8s %-6s %-8s %12.2f %s %s" \
                         port $corner $check $group $worst $start $end]
      }
    }
  }
}

close $channel
