# worst setup and hold slack of each corner and the routing state, after the
# final report
set rpt [open [file join $::env(REPORTS_DIR) 6_signoff.rpt] w]
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $rpt "slack $corner $kind none"
    } else {
      puts $rpt "slack $corner $kind [get_property [lindex $paths 0] slack]"
    }
  }
}
puts $rpt "routed [design_is_routed]"
close $rpt
