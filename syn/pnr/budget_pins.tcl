# Cut pins of a unit

source [file join [file dirname [info script]] budget_read.tcl]

require_env {BUDGET_NETLIST BUDGET_UNIT BUDGET_LIBS BUDGET_INSTANCES BUDGET_PINS}

# Read the unit with its hierarchy
read_design {} $::env(BUDGET_LIBS) $::env(BUDGET_NETLIST) $::env(BUDGET_UNIT)

# List every pin bit of the named instances with the leaf pin that drives it
# and the leaf pins that take it across the boundary: the loads inside for an
# input, the loads outside for an output. After buffering, a path through
# those loads is a path through the hierarchical pin.
set list [open $::env(BUDGET_INSTANCES)]
set instances [split [string trim [read $list]] "\n"]
close $list
set out [open $::env(BUDGET_PINS) w]
set count 0
foreach name $instances {
  set instance [sta::find_instance $name]
  if {$instance eq "NULL" || $instance eq ""} {
    puts "pnr_budget: no instance $name in $::env(BUDGET_UNIT)"
    exit 1
  }
  set prefix "[get_full_name $instance]/"
  foreach pin [get_pins -of_objects $instance] {
    if {[$pin port_name] eq "clk"} {
      continue
    }
    set direction [get_property $pin direction]
    set drivers {}
    set crossing {}
    set iterator [$pin connected_pin_iterator]
    while {[$iterator has_next]} {
      set other [$iterator next]
      if {![$other is_leaf] && ![$other is_top_level_port]} {
        continue
      }
      set other_name [get_full_name $other]
      if {[$other is_driver]} {
        lappend drivers $other_name
      } elseif {([string first $prefix $other_name] == 0) == ($direction eq "input")} {
        lappend crossing $other_name
      }
    }
    $iterator finish
    if {[llength $drivers] > 1} {
      puts "pnr_budget: [get_full_name $pin] has [llength $drivers] drivers"
      exit 1
    }

    # Keep the pins that nothing drives or nothing reads across, for a false path
    if {[llength $drivers] == 0} {
      set drivers [list -]
    }
    puts $out [join [list $name [get_full_name $pin] $direction [lindex $drivers 0] {*}$crossing] "\t"]
    incr count
  }
}
close $out
puts "pnr_budget: $count pin bits of [llength $instances] instances"
