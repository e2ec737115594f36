# Block netlists for layout

# List the objects of a selection, one a line
proc selected {args} {
  set text [string trim [tee -q -s result.string select -list {*}$args]]
  if {$text eq ""} {
    return {}
  }
  return [split $text "\n"]
}

# Read the width of a selected wire from its RTLIL declaration
proc port_width {wire} {
  set text [tee -q -s result.string dump $wire]
  if {[regexp {wire width (\d+)} $text -> width]} {
    return $width
  }
  return 1
}

yosys -import
set script_dir [file dirname [file normalize [info script]]]

# Sub-modules of at least this many cells leave a unit's remainder block
set rest_minimum 5000
if {[info exists ::env(PNR_REST_MIN)]} {
  set rest_minimum $::env(PNR_REST_MIN)
}

# Read the blocks that leave out only named sub-modules of a unit, each given
# as block:unit:module,module
set parts [dict create]
if {[info exists ::env(PNR_PARTS)]} {
  foreach part $::env(PNR_PARTS) {
    lassign [split $part :] name unit modules
    if {$name eq "" || $unit eq "" || $modules eq ""} {
      error "pnr: unparsed part $part, expected block:unit:module,module"
    }
    dict set parts $name [list $unit [split $modules ,]]
  }
}

# Index the modules of the netlist, the tcj_ modules each instantiates and its
# own cells. Parsing the whole default build takes Yosys well over 6 GB, so only
# the modules of one block are parsed at a time.
set netlist [open $::env(PNR_NETLIST)]
fconfigure $netlist -buffersize 4194304 -encoding iso8859-1 -translation lf
set module ""
while {[gets $netlist line] >= 0} {
  if {$module eq ""} {
    if {[regexp {^module \\?(\S+?) ?\(} $line -> module]} {
      set start($module) [expr {[tell $netlist] - [string length $line] - 1}]
      set children($module) {}
      set own_cells($module) 0
    }
  } elseif {$line eq "endmodule"} {
    set finish($module) [tell $netlist]
    set module ""
  } elseif {[regexp {^  \\?(tcj_\S+) } $line -> child]} {
    lappend children($module) $child
  } elseif {[regexp {^  \\?[A-Za-z]\S* \\?\S+ +\($} $line]} {
    incr own_cells($module)
  }
}
if {$module ne ""} {
  error "pnr: netlist ends inside module $module"
}
puts "pnr: [array size start] modules in the netlist"

# Count the cells of a module and every module below it
proc cells_below {module} {
  global children own_cells cell_count
  if {![info exists cell_count($module)]} {
    set total $own_cells($module)
    foreach child $children($module) {
      incr total [cells_below $child]
    }
    set cell_count($module) $total
  }
  return $cell_count($module)
}

# Turn a unit into a block without some of its sub-modules: the named ones,
# or else every one of rest_minimum cells or more. Their instances are removed
# and the nets at their pins become ports of the block. A port that would only
# repeat an input or a constant (the clock, the reset and the configuration
# passing through to the sub-modules, or one sub-module's output wired to
# another) is dropped, because it holds none of the unit's own logic.
proc cut_remainder {unit block {named {}}} {
  global children rest_minimum
  set large {}
  foreach child [lsort -unique $children($unit)] {
    set cells [cells_below $child]
    if {[llength $named] > 0 ? $child in $named : $cells >= $rest_minimum} {
      lappend large $child
      puts "pnr: $block leaves out $child ($cells cells)"
    }
  }
  foreach child $named {
    if {$child ni $large} {
      error "pnr: $unit has no sub-module $child to leave out of $block"
    }
  }
  if {[llength $large] == 0} {
    error "pnr: $unit has no sub-module of $rest_minimum cells or more to leave out"
  }
  yosys rename $unit $block

  # Remove the instances and bring their pins out
  set before [selected $block/x:*]
  expose -evert -sep . {*}[lmap child $large {string cat $block/t:$child}]
  set added {}
  foreach port [selected $block/x:*] {
    if {[lsearch -exact $before $port] < 0} {
      lappend added [string range $port [string length $block/] end]
    }
  }

  # Name the new ports with plain identifiers
  yosys cd $block
  set ports {}
  foreach name $added {
    set plain [string trim [regsub -all {[^A-Za-z0-9_]+} $name _] _]
    yosys rename $name $plain
    lappend ports $plain
  }
  yosys cd ..

  # Drop the ports that repeat an input or a constant. Clean the block first,
  # so that a port wired straight from one sub-module's output to another's
  # input shows as the input it repeats. Such a wire runs between the
  # sub-modules at the unit level and holds none of the block's logic.
  opt_clean -purge
  set dropped 0
  foreach port $ports {
    if {[llength [selected $block/o:$port]] == 0} {
      continue
    }
    if {[llength [selected $block/w:$port %ci1 $block/w:$port %d $block/i:* %d]] == 0} {
      delete -port $block/w:$port
      incr dropped
    }
  }
  opt_clean -purge
  puts "pnr: $block has [expr {[llength $ports] - $dropped}] ports of its own, $dropped pass-through ports dropped"

  # Drop the inputs that nothing in the block reads
  # Most are unit inputs that only the removed sub-modules took, and such a
  # port carries no path of the block but still needs a pin on its edge. A
  # bus of which any bit is read stays whole.
  set unread 0
  set unread_bits 0
  foreach port [selected $block/i:*] {
    if {[llength [selected $port %co1 $port %d]] == 0} {
      incr unread_bits [port_width $port]
      delete -port $port
      incr unread
    }
  }
  opt_clean -purge
  puts "pnr: $block drops $unread inputs that nothing reads ($unread_bits bits)"

  # Drop the output bits that repeat an input or an output bit kept before
  # The unit fans one net out to several sub-module instances (the
  # configuration to each cluster slot, a window column to the neighbouring
  # slots), and the block needs one pin for it. An output keeps its name and
  # the bits that bring a new net out, in order. Every bit that moves or goes
  # is listed with the bit that now stands for it, so that its paths in the
  # unit are budgeted there.
  set ports_file $::env(PNR_OUT)/$block.ports.json
  yosys select -module $block
  write_json -selected $ports_file
  yosys select -clear
  set python python3
  if {[info exists ::env(PNR_PYTHON)]} {
    set python $::env(PNR_PYTHON)
  }
  set plan [exec $python [file join $::script_dir repeated_ports.py] \
    $ports_file $block $::env(PNR_OUT)/$block.aliases]
  file delete $ports_file
  set dropped_bits 0
  yosys cd $block
  foreach line [split $plan "\n"] {
    if {$line eq ""} {
      continue
    }
    set kept [lassign $line port]
    incr dropped_bits [expr {[port_width w:$port] - [llength $kept]}]
    yosys rename $port ${port}_repeated
    yosys delete -port w:${port}_repeated
    if {[llength $kept] > 0} {
      yosys add -output $port [llength $kept]
      set bits [lmap index [lreverse $kept] {string cat ${port}_repeated \[ $index \]}]
      yosys connect -set $port [join $bits ,]
    }
  }
  yosys cd ..
  opt_clean -purge
  puts "pnr: $block drops $dropped_bits output bits that repeat another port"
}

foreach block $::env(PNR_BLOCKS) {
  # Take a unit's remainder (<unit>_rest) or a named part from the unit itself
  set unit $block
  set named {}
  if {[dict exists $parts $block]} {
    lassign [dict get $parts $block] unit named
  } elseif {![info exists start($block)] && [regexp {^(.+)_rest$} $block -> base] && [info exists start($base)]} {
    set unit $base
  }
  if {![info exists start($unit)]} {
    error "pnr: no module $block in the netlist"
  }

  # Collect the unit and every module below it
  set wanted [list $unit]
  for {set index 0} {$index < [llength $wanted]} {incr index} {
    foreach child [lsort -unique $children([lindex $wanted $index])] {
      if {![info exists start($child)]} {
        error "pnr: module $child of $unit is not in the netlist"
      }
      if {[lsearch -exact $wanted $child] < 0} {
        lappend wanted $child
      }
    }
  }

  # Copy their text out and let Yosys check and write the block
  set target $::env(PNR_OUT)/$block.v
  set part [open $target.part w]
  foreach module $wanted {
    seek $netlist $start($module)
    puts -nonewline $part [read $netlist [expr {$finish($module) - $start($module)}]]
  }
  close $part
  design -reset
  foreach lib $::env(PNR_LIBS) {
    read_liberty -lib $lib
  }
  read_verilog $target.part
  if {$unit ne $block} {
    cut_remainder $unit $block $named
  }
  hierarchy -check -top $block
  set written [llength [split [string trim [tee -q -s result.string select -list-mod *]] "\n"]]
  write_verilog -noattr $target.new
  file delete $target.part

  # Keep an unchanged file's date, so that the block is not laid out again
  if {[file exists $target] && ![catch {exec cmp -s $target.new $target}]} {
    file delete $target.new
    puts "pnr: $block unchanged, $written modules"
  } else {
    file rename -force $target.new $target
    puts "pnr: $block written, $written modules"
  }
}
close $netlist
