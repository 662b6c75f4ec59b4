# worst setup and hold slack of each corner, the limit violations and the
# routing state, after the final report
set rpt [open [file join $::env(REPORTS_DIR) 6_signoff.rpt] w]
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
      -group_path_count 1 -endpoint_path_count 1]
    if {[llength $paths] == 0} {
      puts $rpt "slack $corner $kind none"
    } else {
      puts $rpt "slack $corner $kind [get_property [lindex $paths 0] slack]"
    }
  }
}
puts $rpt "violations max_slew [sta::max_slew_violation_count]"
puts $rpt "violations max_capacitance [sta::max_capacitance_violation_count]"
puts $rpt "violations max_fanout [sta::max_fanout_violation_count]"
puts $rpt "routed [design_is_routed]"
close $rpt
