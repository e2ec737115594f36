# Worst paths through the cut pins of a unit

source [file join [file dirname [info script]] budget_read.tcl]

require_env {BUDGET_NETLIST BUDGET_UNIT BUDGET_LIBS BUDGET_LEFS BUDGET_SDC BUDGET_LATENCY
  BUDGET_PINS BUDGET_PATHS}
set latency $::env(BUDGET_LATENCY)

# Read the unit flat, with the unit budgets at its own ports
read_design $::env(BUDGET_LEFS) $::env(BUDGET_LIBS) $::env(BUDGET_NETLIST) $::env(BUDGET_UNIT)
read_sdc $::env(BUDGET_SDC)
set period [get_property [get_clocks clk] period]

# Give the clock pins the latency of a block clock tree
set clock_count [set_block_latency $latency]
puts "pnr_budget: $latency ns of clock latency on $clock_count clock pins"

# Note the cells of the netlist, because the buffers added below belong to
# no block
set original [dict create]
foreach cell [get_cells *] {
  dict set original [get_full_name $cell] 1
}
set sequential [dict create]
foreach cell [concat [all_registers -cells] [get_cells -quiet -filter "is_memory == 1" *]] {
  dict set sequential [get_full_name $cell] 1
}

# Buffer the nets as make synth does before timing
puts "pnr_budget: buffering high-fanout nets with repair_design -pre_placement"
set_max_fanout 32 [current_design]
repair_design -pre_placement
puts [format "pnr_budget: worst setup slack %.3f ns" [expr {[sta::worst_slack_cmd max] * 1e9}]]

# Read the instances that own a block, deepest first
set list [open $::env(BUDGET_PINS)]
set lines [split [string trim [read $list]] "\n"]
close $list
set owners [dict create "" 1]
foreach line $lines {
  dict set owners [lindex [split $line "\t"] 0] 1
}
set owners [lsort -decreasing -command {apply {{x y} {expr {[string length $x] - [string length $y]}}}} [dict keys $owners]]

# Find the block owner of a leaf pin, or - for a buffer added above
proc owner {pin} {
  global owners original
  if {[$pin is_top_level_port]} {
    return ""
  }
  set cell [get_full_name [$pin instance]]
  if {![dict exists $original $cell]} {
    return -
  }
  foreach name $owners {
    if {$name eq "" || [string first "$name/" $cell] == 0} {
      return $name
    }
  }
}

# List the owners a net passes from one owner to another: up to the common
# parent, then down
proc owner_chain {from to} {
  set up [list $from]
  set node $from
  while {$node ne "" && [string first "$node/" "$to/"] != 0} {
    set node [parent_owner $node]
    lappend up $node
  }
  set down {}
  set node $to
  while {$node ne [lindex $up end]} {
    set down [linsert $down 0 $node]
    set node [parent_owner $node]
  }
  return [concat $up $down]
}

proc parent_owner {name} {
  global owners
  foreach node $owners {
    if {$node ne $name && ($node eq "" || [string first "$node/" $name] == 0)} {
      return $node
    }
  }
  return ""
}

proc worst_arrival {pin} {
  set arrival -1e30
  foreach edge {rise fall} {
    set value [get_property $pin arrival_max_$edge]
    if {$value ne "" && $value > $arrival} {
      set arrival $value
    }
  }
  return $arrival
}

proc earliest_arrival {pin} {
  set arrival ""
  foreach edge {rise fall} {
    set value [get_property $pin arrival_min_$edge]
    if {$value ne "" && abs($value) < 1e6 && ($arrival eq "" || $value < $arrival)} {
      set arrival $value
    }
  }
  return $arrival
}

# Find the latest time a pin's hold checks need its data to stay, from its
# worst hold slack, or nothing where no hold check is reached
proc hold_required {pin} {
  set slack [get_property $pin slack_min]
  set arrival [earliest_arrival $pin]
  if {$slack eq "" || abs($slack) > 1e6 || $arrival eq ""} {
    return ""
  }
  return [expr {$arrival - $slack}]
}

proc slack_of {pin} {
  set slack [get_property $pin slack_max]
  if {$slack eq "" || abs($slack) > 1e6} {
    return ""
  }
  return $slack
}

# Pick the pin of a list with the least slack
proc worst_of {pins} {
  set worst ""
  set least ""
  foreach pin $pins {
    set slack [slack_of $pin]
    if {$slack ne "" && ($least eq "" || $slack < $least)} {
      set worst $pin
      set least $slack
    }
  }
  return $worst
}

# Follow the least slack from a pin to its endpoint. On a net every load
# has the driver's arrival, so the least slack is the earliest required time.
proc trace_forward {pin} {
  global sequential
  set pins [list $pin]
  while {1} {
    if {[$pin is_top_level_port]} {
      if {[get_property $pin direction] eq "output"} {
        break
      }
      set next [net_loads $pin]
    } elseif {[get_property $pin direction] eq "input"} {
      set cell [$pin instance]
      if {[dict exists $sequential [get_full_name $cell]]} {
        break
      }
      set next [get_pins -quiet -of_objects $cell -filter "direction == output"]
    } else {
      set next [net_loads $pin]
    }
    set pin [worst_of $next]
    if {$pin eq ""} {
      break
    }
    lappend pins $pin
  }
  return $pins
}

proc net_loads {driver} {
  set loads {}
  set iterator [$driver connected_pin_iterator]
  while {[$iterator has_next]} {
    set other [$iterator next]
    if {$other eq $driver} {
      continue
    }
    if {[$other is_top_level_port]} {
      if {[get_property $other direction] eq "output"} {
        lappend loads $other
      }
    } elseif {[$other is_leaf] && ![$other is_driver]} {
      lappend loads $other
    }
  }
  $iterator finish
  return $loads
}

# Take the worst path through each cut pin from one timing update: the worst
# slack path into its worst load across, then the least slack onwards
set out [open $::env(BUDGET_PATHS) w]
puts $out [format "period\t%.4f" $period]
puts $out [format "latency\t%.4f" $latency]
set counts [dict create path 0 none 0 unread 0 undriven 0]
set start_time [clock seconds]
foreach line $lines {
  set fields [split $line "\t"]
  lassign $fields instance pin direction driver_name
  set loads {}
  foreach name [lrange $fields 4 end] {
    set load [sta::find_pin $name]
    if {$load eq "NULL" || $load eq ""} {
      puts "pnr_budget: no leaf pin $name after buffering"
      exit 1
    }
    lappend loads $load
  }
  if {$driver_name eq "-"} {
    set status undriven
  } elseif {[llength $loads] == 0} {
    set status unread
  } else {
    set load [worst_of $loads]
    set status [expr {$load eq "" ? "none" : "path"}]
  }
  dict incr counts $status
  set done [tcl::mathop::+ {*}[dict values $counts]]
  if {$done % 1000 == 0} {
    puts "pnr_budget: $done of [llength $lines] pins after [expr {[clock seconds] - $start_time}] s"
  }
  if {$status ne "path"} {
    puts $out [join [list $instance $pin $direction $status] "\t"]
    continue
  }

  # Take the start and the arrivals from the worst slack path into the load
  set driver [sta::find_pin $driver_name]
  set path [sta::vertex_worst_slack_path [lindex [$load vertices] 0] max]
  set back [lreverse [$path pins]]
  if {[lindex $back end] ne $load} {
    set back [lreverse $back]
  }
  set first [lindex $back 0]
  set start_arrival [worst_arrival $first]

  # Start a register path at its output, with the clock latency
  for {set index 0} {$index < [llength $back]} {incr index} {
    set point [lindex $back $index]
    if {![$point is_top_level_port] && [get_property $point direction] eq "output" &&
        [dict exists $sequential [get_full_name [$point instance]]]} {
      set back [lrange $back $index end]
      set first $point
      set start_arrival $latency
      break
    }
  }
  if {[lsearch -exact $back $driver] < 0} {
    puts "pnr_budget: worst path through $pin misses its driver $driver_name"
    exit 1
  }

  # Take the driver's arrival on the path. The path object keeps no arrival
  # per point, so behind added buffers take the later edge that reaches the
  # load in time.
  set load_arrival [expr {[$path arrival] * 1e9}]
  if {[lindex $back end-1] eq $driver} {
    set arrival $load_arrival
  } else {
    set arrival ""
    foreach edge {rise fall} {
      set value [get_property $driver arrival_max_$edge]
      if {$value <= $load_arrival + 1e-4 && ($arrival eq "" || $value > $arrival)} {
        set arrival $value
      }
    }
    if {$arrival eq ""} {
      set arrival [worst_arrival $driver]
    }
  }

  # Find the endpoint and its required time
  set forward [trace_forward $load]
  set endpoint [lindex $forward end]
  set slack [slack_of $load]
  set required ""
  foreach edge {rise fall} {
    set edge_slack [get_property $endpoint slack_max_$edge]
    set value [expr {[get_property $endpoint arrival_max_$edge] + $edge_slack}]
    if {$required eq "" || abs($edge_slack - $slack) < 1e-4} {
      set required $value
    }
  }
  set end_arrival [expr {$required - $slack}]

  # List the block boundaries on the path with their arrivals. A pin may
  # have later arrivals from other paths, so bound every arrival by the
  # driver's before it and read it from the required time after it.
  set crossings {}
  set times {}
  foreach point [lrange $back 0 end-1] {
    lappend times [expr {min([worst_arrival $point], $arrival)}]
  }
  foreach point $forward {
    set time [expr {[worst_arrival $point] + [slack_of $point] - $slack}]
    lappend times [expr {min(max($time, $arrival), $end_arrival)}]
  }
  set pins [concat [lrange $back 0 end-1] $forward]
  set previous_time 0
  set previous_owner -
  foreach point $pins point_time $times {
    set node [owner $point]
    if {$node eq "-"} {
      continue
    }
    if {$previous_owner ne "-" && $node ne $previous_owner} {
      set time [format %.4f $previous_time]
      set chain [owner_chain $previous_owner $node]
      foreach from [lrange $chain 0 end-1] to [lrange $chain 1 end] {
        lappend crossings "$time:$from>$to"
      }
    }
    set previous_time $point_time
    set previous_owner $node
  }
  # Take the earliest change at the driver and the latest hold requirement
  # across the cut, for the minimum delay
  set early [earliest_arrival $driver]
  set hold ""
  foreach other $loads {
    set value [hold_required $other]
    if {$value ne "" && ($hold eq "" || $value > $hold)} {
      set hold $value
    }
  }
  set early [expr {$early eq "" ? "-" : [format %.4f $early]}]
  set hold [expr {$hold eq "" ? "-" : [format %.4f $hold]}]

  puts $out [join [list $instance $pin $direction path \
    [format %.4f $start_arrival] [format %.4f $arrival] [format %.4f $end_arrival] \
    [format %.4f $required] [format %.4f $slack] \
    [get_full_name $first] [get_full_name $endpoint] [join $crossings " "] $early $hold] "\t"]
}
puts $out "complete"
close $out
puts "pnr_budget: [llength $lines] pins timed in [expr {[clock seconds] - $start_time}] s, $counts"
