# Timing repair after detailed routing

# The repairs after global routing time estimated wires, and flop to SRAM
# macro paths lost up to 0.4 ns of hold slack once routed and extracted. This
# repair times the routed wires with the extraction of the final report. It
# buffers nets beyond the library's slew and load limits, sizes up cells on
# setup paths and buffers hold paths that miss, and routes only the changed
# nets again.
set margin $::env(TCJ_ROUTE_HOLD_MARGIN)
set block [ord::get_db_block]

# Find the worst slack (ns) of max or min paths, of one corner or of all
proc tcj_worst_slack {path_delay args} {
  set path_end [lindex [find_timing_paths -path_delay $path_delay {*}$args \
    -sort_by_slack -group_path_count 1] 0]
  if {$path_end eq ""} {
    return none
  }
  return [format %.3f [get_property $path_end slack]]
}

# Extract the routed wires as the final report does
define_process_corner -ext_model_index 0 X
log_cmd extract_parasitics -ext_model_file $::env(RCX_RULES)
set spef $::env(RESULTS_DIR)/5_2_route_repair.spef
log_cmd write_spef $spef
log_cmd read_spef $spef
file delete $::env(DESIGN_NAME).totCap

# Mark the parasitics as routed before any repair
# Without it the repairs fell back to wire load models for the nets they
# change, and repair_design left the long window read net of the spy
# unbuffered. With it the changed nets are estimated from their global routes.
est::set_parasitics_src detailed_routing
foreach corner $::env(CORNERS) {
  puts "route_hold: $corner corner on routed wires, setup slack\
    [tcj_worst_slack max -corner $corner] ns, hold slack [tcj_worst_slack min -corner $corner] ns"
}

# Skip the repair when setup holds zero, hold the margin and no net is
# beyond the library's slew and load limits
set setup [tcj_worst_slack max]
set hold [tcj_worst_slack min]
set repair_setup [expr {$setup ne "none" && $setup < 0}]
set repair_hold [expr {$hold ne "none" && $hold < $margin}]
set limits [expr {[sta::max_slew_violation_count] + [sta::max_capacitance_violation_count]}]
puts "route_hold: $limits slew and load violations on routed wires"
if {!$repair_setup && !$repair_hold && $limits == 0} {
  puts "route_hold: no repair needed"
  return
}

# Note every instance before the repair
set before [dict create]
foreach inst [$block getInsts] {
  dict set before [$inst getName] [list [[$inst getMaster] getName] \
    [$inst getLocation] [$inst getOrient]]
}
if {[env_var_exists_and_non_empty DONT_USE_CELLS]} {
  set_dont_use $::env(DONT_USE_CELLS)
}
log_cmd global_route -start_incremental

# Buffer the nets beyond the slew and load limits
# A single-drive gate can be left driving a long wire that the estimate put
# within the limits, and such a net can be slower by nanoseconds once routed.
if {$limits > 0} {
  if {[catch {log_cmd repair_design -verbose} message]} {
    puts "route_hold: slew and load repair stopped: $message"
  }
  set setup [tcj_worst_slack max]
  set repair_setup [expr {$setup ne "none" && $setup < 0}]
}

# Size up cells on the setup paths
# Only sizing runs here, which splits no net, so few nets are routed again.
# An error in either repair leaves a consistent netlist, so the changes made so
# far are still legalized and routed, and the final report judges the result.
if {$repair_setup} {
  if {[catch {log_cmd repair_timing -setup -setup_margin 0 -sequence sizeup \
    -skip_pin_swap -skip_gate_cloning -skip_buffer_removal -skip_last_gasp \
    -skip_vt_swap -skip_crit_vt_swap -verbose} message]} {
    puts "route_hold: setup repair stopped: $message"
  }
}

# Buffer the hold paths, keeping setup slack above zero
if {$repair_hold} {
  if {[catch {log_cmd repair_timing -hold -hold_margin $margin -setup_margin 0 \
    -verbose} message]} {
    puts "route_hold: hold repair stopped: $message"
  }
}

# Legalize the new and resized cells around the routed ones
# Every unchanged cell is held in place, because a moved cell would leave its
# routed wires behind. Only if that cannot be legalized are the other cells
# allowed to move, and their nets are routed again.
set held {}
foreach inst [$block getInsts] {
  set name [$inst getName]
  if {[dict exists $before $name] && [$inst getPlacementStatus] eq "PLACED" &&
      [lindex [dict get $before $name] 0] eq [[$inst getMaster] getName]} {
    $inst setPlacementStatus FIRM
    lappend held $inst
  }
}
if {[catch {log_cmd detailed_placement} message]} {
  puts "route_hold: legalizing with the routed cells held failed: $message"
  foreach inst $held {
    $inst setPlacementStatus PLACED
  }
  set held {}
  log_cmd detailed_placement
}
foreach inst $held {
  $inst setPlacementStatus PLACED
}
if {[catch {log_cmd check_placement -verbose} message]} {
  puts "route_hold: placement check failed: $message"
}
# Let the incremental route of the changed nets end with overflow. Without it
# the spy's run stopped with GRT-0116 where the channels between its macros
# were already full. The detailed router routes those nets, and the final
# report's DRC count judges the result.
log_cmd global_route -end_incremental -allow_congestion

# Collect the nets of new, resized and moved cells
set nets [dict create]
set added 0
set changed 0
foreach inst [$block getInsts] {
  set name [$inst getName]
  if {[dict exists $before $name]} {
    if {[dict get $before $name] eq [list [[$inst getMaster] getName] \
      [$inst getLocation] [$inst getOrient]]} {
      continue
    }
    incr changed
  } else {
    incr added
  }
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if {$net ne "NULL" && ![$net isSpecial] && [$net getSigType] ni {POWER GROUND}} {
      dict set nets [$net getName] $net
    }
  }
}
puts "route_hold: $added cells added, $changed changed, [dict size $nets] nets to route again"
if {[dict size $nets] == 0} {
  return
}

# Remove the wires of those nets and route them again
# The detailed router keeps every other wire and routes only the nets that
# have none, with the arguments of its first pass.
dict for {name net} $nets {
  set wire [$net getWire]
  if {$wire ne "NULL"} {
    odb::dbWire_destroy $wire
  }
}
log_cmd detailed_route {*}$::all_args
