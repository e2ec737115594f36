# Pre-layout timing of a cut block with and without its budgets

foreach name {CHECK_NETLIST CHECK_BLOCK CHECK_LIBS CHECK_LEFS CHECK_SDC CHECK_LATENCY
  CHECK_BUDGET_DIR CHECK_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "pnr_budget: $name is not set"
    exit 1
  }
}
set block $::env(CHECK_BLOCK)

# Read the block
foreach lef $::env(CHECK_LEFS) {
  read_lef $lef
}
foreach lib $::env(CHECK_LIBS) {
  read_liberty $lib
}
read_verilog $::env(CHECK_NETLIST)
link_design $block

# Apply the constraints and the clock latency of the unit timing
proc constrain {} {
  read_sdc $::env(CHECK_SDC)
  set clock_pins [all_registers -clock_pins]
  foreach macro [get_cells -quiet -filter "is_memory == 1" *] {
    lappend clock_pins {*}[get_pins -quiet -of_objects $macro -filter "is_clock == 1"]
  }
  set_clock_latency $::env(CHECK_LATENCY) $clock_pins
}

# Report the worst setup path as slack, start and end
proc worst {} {
  set path_ends [find_timing_paths -path_delay max]
  if {[llength $path_ends] == 0} {
    return [list none - -]
  }
  set path_end [lindex $path_ends 0]
  return [list [format %.3f [get_property $path_end slack]] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

# Time with the unit budgets, after the buffering of the unit timing
unset -nocomplain ::env(TCJ_BUDGET_DIR)
constrain
set_max_fanout 32 [current_design]
repair_design -pre_placement
set unit [worst]
puts "pnr_budget: $block with the unit budgets: [join $unit { }]"

# Time again with the fragment on top
set fragment [file join $::env(CHECK_BUDGET_DIR) $block.sdc]
if {[file exists $fragment]} {
  set ::env(TCJ_BUDGET_DIR) $::env(CHECK_BUDGET_DIR)
  constrain
  set budget [worst]
  set source fragment
} else {
  set budget $unit
  set source "unit budgets"
}
puts "pnr_budget: $block with the $source: [join $budget { }]"

set out [open $::env(CHECK_OUT) w]
puts $out [join [list $block [lindex $unit 0] [lindex $budget 0] $source {*}[lrange $budget 1 2]] "\t"]
close $out
