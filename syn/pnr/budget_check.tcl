# Pre-layout timing of a cut block with and without its budgets

source [file join [file dirname [info script]] budget_read.tcl]

require_env {CHECK_NETLIST CHECK_BLOCK CHECK_LIBS CHECK_LEFS CHECK_SDC CHECK_LATENCY
  CHECK_BUDGET_DIR CHECK_OUT}
set block $::env(CHECK_BLOCK)

# Read the block
read_design $::env(CHECK_LEFS) $::env(CHECK_LIBS) $::env(CHECK_NETLIST) $block

# Apply the constraints and the clock latency of the unit timing
proc constrain {} {
  read_sdc $::env(CHECK_SDC)
  set_block_latency $::env(CHECK_LATENCY)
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
