# Static timing of a synthesized netlist at one corner

foreach name {STA_NETLIST STA_TOP STA_LIBS STA_SDC STA_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "synth_sta: $name is not set"
    exit 1
  }
}
set out $::env(STA_OUT)
set stage_limit ""
if {[info exists ::env(STA_STAGE_LIMIT)]} {
  set stage_limit $::env(STA_STAGE_LIMIT)
}
set path_count 20

# Write one line per path end: slack, delay, start point, end point
proc write_paths {file_name path_ends period} {
  set channel [open $file_name w]
  foreach path_end $path_ends {
    set slack [get_property $path_end slack]
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    puts $channel [format "%.4f\t%.4f\t%s\t%s" $slack [expr {$period - $slack}] $start $end]
  }
  puts $channel "# end of list"
  close $channel
}

# Read the netlist and constraints
puts "synth_sta: reading $::env(STA_NETLIST)"
if {[info exists ::env(STA_LEFS)]} {
  foreach lef $::env(STA_LEFS) {
    read_lef $lef
  }
}
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)
set period [get_property [get_clocks clk] period]

# Buffer the nets that placement would buffer, when run in OpenROAD. Without
# it a select that drives two thousand flops through one gate shows up as a
# path of a hundred nanoseconds. No wire load is set, because nothing is placed,
# and the fanout limit only guides this estimate. Plain repair_design left most
# fanout violations of the unplaced netlist in place (1,112 buffers for 15,997
# nets), so the pre-placement buffering is used.
#
# Remove the synthesis buffers first, as the layout flow does at floorplan
# (REMOVE_ABC_BUFFERS). ABC drives a wide fanout through a ladder of single
# buffers, each driving the next and one load, and in the clusterer's plateau
# tracker such ladders made up a third of its longest path.
if {[info exists ::env(STA_REPAIR)] && $::env(STA_REPAIR) eq "1"} {
  puts "synth_sta: removing the synthesis buffers"
  remove_buffers
  puts "synth_sta: buffering high-fanout nets with repair_design -pre_placement"
  set_max_fanout 32 [current_design]
  repair_design -pre_placement
}

# Summarize setup and hold
puts "synth_sta: timing the whole design"
set summary [open $out/summary.txt w]
puts $summary [format "period %.4f" $period]
puts $summary [format "setup_wns %.4f" [expr {[sta::worst_slack_cmd max] * 1e9}]]
puts $summary [format "setup_tns %.4f" [expr {[sta::total_negative_slack_cmd max] * 1e9}]]
puts $summary [format "hold_wns %.4f" [expr {[sta::worst_slack_cmd min] * 1e9}]]
puts $summary [format "hold_tns %.4f" [expr {[sta::total_negative_slack_cmd min] * 1e9}]]
puts $summary [format "registers %d" [llength [all_registers]]]

# List the worst paths, one per endpoint
write_paths $out/setup_paths.tsv [find_timing_paths -path_delay max \
  -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack] $period
write_paths $out/hold_paths.tsv [find_timing_paths -path_delay min \
  -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack] $period
report_checks -path_delay max -format full_clock_expanded -fields {fanout cap slew} \
  > $out/worst_setup.txt
report_checks -path_delay min -format full_clock_expanded > $out/worst_hold.txt

# Time register-to-register paths alone
puts "synth_sta: timing register-to-register paths"
set_false_path -from [all_inputs]
set_false_path -to [all_outputs]
set internal [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1]
if {[llength $internal] == 0} {
  puts "synth_sta: no register-to-register path found"
  exit 1
}
set internal_slack [get_property [lindex $internal 0] slack]
puts $summary [format "internal_delay %.4f" [expr {$period - $internal_slack}]]
report_checks -path_delay max -format full_clock_expanded -fields {fanout cap slew} \
  > $out/worst_internal.txt

# List every endpoint slower than the reference stage
if {$stage_limit ne ""} {
  puts "synth_sta: listing endpoints slower than $stage_limit ns"
  puts $summary [format "stage_limit %.4f" $stage_limit]
  set violators [find_timing_paths -path_delay max -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max [expr {$period - $stage_limit}] -sort_by_slack]
  write_paths $out/stage_paths.tsv $violators $period
  puts $summary [format "stage_violators %d" [llength $violators]]
}

puts $summary "complete"
close $summary
puts "synth_sta: reports in $out"
