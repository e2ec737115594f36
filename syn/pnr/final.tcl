# Corner slacks and routing check

set report [open $::env(REPORTS_DIR)/6_pnr_check.rpt w]
puts $report "design $::env(DESIGN_NAME)"

# Report the worst setup and hold slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check path_delay} {setup max hold min} {
    set path_end [lindex [find_timing_paths -path_delay $path_delay -corner $corner \
      -sort_by_slack -group_path_count 1] 0]
    if {$path_end eq ""} {
      set slack none
    } else {
      set slack [format %.3f [get_property $path_end slack]]
    }
    puts $report "corner $corner $check worst slack $slack"
  }
}

# Count signal nets with more than one pin and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted nets $unrouted"
puts $report "complete"
close $report
