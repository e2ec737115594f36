# Worst paths through the cut pins of a unit

foreach name {BUDGET_NETLIST BUDGET_UNIT BUDGET_LIBS BUDGET_LEFS BUDGET_SDC BUDGET_LATENCY
  BUDGET_PINS BUDGET_PATHS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "pnr_budget: $name is not set"
    exit 1
  }
}
set latency $::env(BUDGET_LATENCY)

# Read the unit flat, with the unit budgets at its own ports
foreach lef $::env(BUDGET_LEFS) {
  read_lef $lef
}
foreach lib $::env(BUDGET_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BUDGET_NETLIST)
link_design $::env(BUDGET_UNIT)
read_sdc $::env(BUDGET_SDC)
set period [get_property [get_clocks clk] period]

# Give the register and macro clock pins the latency of a block clock tree.
# The ports keep none, because the unit budgets count from the clock edge at
# the block's clock pin.
set clock_pins [all_registers -clock_pins]
foreach macro [get_cells -quiet -filter "is_memory == 1" *] {
  lappend clock_pins {*}[get_pins -quiet -of_objects $macro -filter "is_clock == 1"]
}
set_clock_latency $latency $clock_pins
puts "pnr_budget: $latency ns of clock latency on [llength $clock_pins] clock pins"

# Buffer the nets as make synth does before timing
puts "pnr_budget: buffering high-fanout nets with repair_design -pre_placement"
set_max_fanout 32 [current_design]
repair_design -pre_placement
puts [format "pnr_budget: worst setup slack %.3f ns" [expr {[sta::worst_slack_cmd max] * 1e9}]]

# Take the worst path through each cut pin
set list [open $::env(BUDGET_PINS)]
set lines [split [string trim [read $list]] "\n"]
close $list
set out [open $::env(BUDGET_PATHS) w]
puts $out [format "period\t%.4f" $period]
puts $out [format "latency\t%.4f" $latency]
set done 0
set start_time [clock seconds]
foreach line $lines {
  set fields [split $line "\t"]
  lassign $fields instance pin direction driver
  set loads {}
  foreach name [lrange $fields 4 end] {
    set load [sta::find_pin $name]
    if {$load eq "NULL" || $load eq ""} {
      puts "pnr_budget: no leaf pin $name after buffering"
      exit 1
    }
    lappend loads $load
  }
  set path_ends [find_timing_paths -through $loads -path_delay max]
  incr done
  if {$done % 500 == 0} {
    puts "pnr_budget: $done of [llength $lines] pins after [expr {[clock seconds] - $start_time}] s"
  }
  if {[llength $path_ends] == 0} {
    puts $out [join [list $instance $pin $direction none] "\t"]
    continue
  }

  # Start at the launching clock edge for a register, at the port otherwise
  set path_end [lindex $path_ends 0]
  set points [get_property $path_end points]
  set first [get_property [lindex $points 0] pin]
  if {[$first is_top_level_port]} {
    set start_arrival [get_property [lindex $points 0] arrival]
  } else {
    set start_arrival $latency
  }

  # Cross at the driver of the cut net
  set arrival ""
  foreach point $points {
    if {[get_full_name [get_property $point pin]] eq $driver} {
      set arrival [get_property $point arrival]
    }
  }
  if {$arrival eq ""} {
    puts "pnr_budget: worst path through $pin misses its driver $driver"
    exit 1
  }
  set end_arrival [get_property [lindex $points end] arrival]
  set slack [get_property $path_end slack]
  puts $out [join [list $instance $pin $direction path \
    [format %.4f $start_arrival] [format %.4f $arrival] [format %.4f $end_arrival] \
    [format %.4f [expr {$end_arrival + $slack}]] [format %.4f $slack] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]] "\t"]
}
puts $out "complete"
close $out
puts "pnr_budget: $done pins timed in [expr {[clock seconds] - $start_time}] s"
