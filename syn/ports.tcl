# Unit boundary paths
yosys -import

# Check the unit ports by default, or the RAM pins with the argument macros
set mode [expr {$argc > 0 ? [lindex $argv 0] : "ports"}]
if {$mode ni {ports macros}} {
  error "elab: unknown check $mode"
}

# A path ends at a flop. A RAM read port without a clock is a select of the
# stored words by its address, so it passes its address and enable.
set flops {-$dff,$dffe,$adff,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre}
# The towers of tcj_perm may cross selects only as their data
set select_data {-$mux,$pmux,$bmux[A,B]}

# Keep the units and flatten everything below them. A synchronous RAM read
# port becomes an asynchronous one and a flop. The RAM check also keeps every
# tcj_ram_sp, so that its pins stay visible.
hierarchy -check -top tcj_top
procs
setattr -mod -unset keep_hierarchy
setattr -mod -set keep_hierarchy 1 A:top/c:* %M
# The unit instances of the top, each as its instance, module and source name
proc unit_cells {} {
  set units {}
  foreach cell [listing tcj_top/c:*] {
    set module [lindex [listing $cell %M] 0]
    if {$module ne ""} {
      lappend units [port_name $cell] $module [lindex [split $module {$}] 0]
    }
  }
  return $units
}

if {$mode eq "macros"} {
  select -assert-any =tcj_ram_sp*
  set ram_modules [llength [split [string trim [tee -q -s result.string select -list-mod =tcj_ram_sp*]] "\n"]]
  setattr -mod -set keep_hierarchy 1 =tcj_ram_sp*
}
flatten
memory_nordff
opt_expr -fine
opt_clean -purge

# The objects of a selection, one per element
proc listing {args} {
  return [split [string trim [tee -q -s result.string select -list {*}$args]] "\n"]
}

# An object's name without its module
proc port_name {object} {
  return [lindex [split $object /] end]
}

# Find the ports of $to in $module that a port of $from reaches through the
# cells that $stop does not end a path at. Name the ports of each path and the
# named wires it passes, and keep the selection for the closing assertion.
set failed {}
proc check_paths {name module stop from to {describe port_name}} {
  set from [lmap term $from {expr {[string match %* $term] ? $term : "$module/$term"}}]
  set to [lmap term $to {expr {[string match %* $term] ? $term : "$module/$term"}}]
  set outs [listing {*}$from %co*:$stop {*}$to %i]
  foreach out $outs {
    set ins [listing $out %ci*:$stop {*}$from %i]
    log -stderr "elab: $name: path from [join [lmap in $ins {port_name $in}] {, }] to [$describe $out]"
    set names {}
    foreach wire [listing {*}$from %co*:$stop $out %ci*:$stop %i $module/w:* %i] {
      if {![regexp {/\$} $wire] && $wire ni $ins && $wire ne $out} {
        lappend names [port_name $wire]
      }
    }
    if {[llength $names] > 0} {
      log -stderr "elab: $name: through [join [lrange $names 0 11] {, }]"
    }
  }
  if {[llength $outs] > 0} {
    lappend ::failed [list {*}$from %co*:$stop {*}$to %i]
  }
  return [expr {[llength $outs] == 0}]
}

# A unit's result, with what its pass holds
proc result {pass {note ""}} {
  return [expr {$pass ? "pass$note" : "FAIL"}]
}

# Name the RAM pins that a wire drives, and the wire where it has a name
set ram_pins {en we addr wdata wmask}
proc ram_pin_names {wire} {
  set module [lindex [split $wire /] 0]
  set names {}
  foreach pin $::ram_pins {
    foreach ram [listing $wire %co:+\[$pin\] $module/t:tcj_ram_sp* %i] {
      lappend names "[port_name $ram].$pin"
    }
  }
  set text [join [lrange $names 0 3] {, }]
  if {[llength $names] > 4} {
    append text " and [expr {[llength $names] - 4}] more"
  }
  if {![regexp {/\$} $wire]} {
    append text " (wire [port_name $wire])"
  }
  return $text
}

if {$mode eq "macros"} {
  # Check the RAMs of each unit. A unit input may reach an input pin of a
  # tcj_ram_sp only through a flop. A RAM ends a path, because its read data
  # leaves from a flop in the model and in the macro.
  set rams_found 0
  foreach {instance module source} [unit_cells] {
    set rams [lmap ram [listing $module/t:tcj_ram_sp*] {port_name $ram}]
    incr rams_found [llength $rams]
    if {[llength $rams] == 0} {
      log -stderr "elab: $instance ($source): no RAM"
      continue
    }
    select -assert-any $module/i:*
    set pins [list t:tcj_ram_sp* %ci:+\[[join $ram_pins ,]\] t:tcj_ram_sp* %d]
    select -assert-any {*}[lmap term $pins {expr {[string match %* $term] ? $term : "$module/$term"}}]
    set pass [check_paths $instance $module $flops:[join $rams :] {i:*} $pins ram_pin_names]
    set count [expr {[llength $rams] == 1 ? "1 RAM" : "[llength $rams] RAMs"}]
    log -stderr "elab: $instance ($source): $count, [result $pass]"
  }

  # Fail on a RAM outside the units
  if {$rams_found != $ram_modules} {
    error "elab: $rams_found RAMs found in the units of $ram_modules in the design"
  }
} else {
  # Each unit alone. The towers of tcj_perm cross its exchange selects as their
  # data from arrival.tower to strip.tower, and every other pair of ports is held.
  set units {}
  foreach {instance module source} [unit_cells] {
    select -assert-any $module/i:*
    select -assert-any $module/o:*
    set ports "[llength [listing $module/i:*]] inputs, [llength [listing $module/o:*]] outputs"
    if {$source eq "tcj_perm"} {
      select -assert-count 1 $module/i:arrival.tower
      select -assert-count 1 $module/o:strip.tower
      set pass [expr {[check_paths $instance $module $flops {i:* i:arrival.tower %d} {o:*}] &
        [check_paths $instance $module $flops {i:arrival.tower} {o:* o:strip.tower %d}] &
        [check_paths "$instance (towers only as select data)" $module $flops:$select_data {i:arrival.tower} {o:*}]}]
      set note ", towers only from arrival.tower to strip.tower as select data"
      log -stderr "elab: $instance ($source): $ports, [result $pass $note]"
    } else {
      lappend units $instance
      set pass [check_paths $instance $module $flops {i:*} {o:*}]
      log -stderr "elab: $instance ($source): $ports, [result $pass]"
    }
  }

  # The top, where every unit but tcj_perm ends a path
  select -assert-any tcj_top/i:*
  select -assert-any tcj_top/o:*
  set ports "[llength [listing tcj_top/i:*]] inputs, [llength [listing tcj_top/o:*]] outputs"
  set pass [check_paths tcj_top tcj_top $flops:[join $units :] {i:*} {o:*}]
  log -stderr "elab: tcj_top: $ports, [result $pass]"
}

# Fail on the first selection that holds a path
foreach selection $failed {
  select -assert-none {*}$selection
}
