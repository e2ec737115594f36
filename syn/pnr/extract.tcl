# Block netlists for layout

yosys -import

# Index the modules of the netlist and the tcj_ modules each instantiates.
# Parsing the whole default build takes Yosys well over 6 GB, so only the
# modules of one block are parsed at a time.
set netlist [open $::env(PNR_NETLIST)]
fconfigure $netlist -buffersize 4194304 -encoding iso8859-1 -translation lf
set module ""
while {[gets $netlist line] >= 0} {
  if {$module eq ""} {
    if {[regexp {^module \\?(\S+?) ?\(} $line -> module]} {
      set start($module) [expr {[tell $netlist] - [string length $line] - 1}]
      set children($module) {}
    }
  } elseif {$line eq "endmodule"} {
    set finish($module) [tell $netlist]
    set module ""
  } elseif {[regexp {^  \\?(tcj_\S+) } $line -> child]} {
    lappend children($module) $child
  }
}
if {$module ne ""} {
  error "pnr: netlist ends inside module $module"
}
puts "pnr: [array size start] modules in the netlist"

foreach block $::env(PNR_BLOCKS) {
  if {![info exists start($block)]} {
    error "pnr: no module $block in the netlist"
  }

  # Collect the block and every module below it
  set wanted [list $block]
  for {set index 0} {$index < [llength $wanted]} {incr index} {
    foreach child [lsort -unique $children([lindex $wanted $index])] {
      if {![info exists start($child)]} {
        error "pnr: module $child of $block is not in the netlist"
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
  hierarchy -check -top $block
  write_verilog -noattr $target.new
  file delete $target.part

  # Keep an unchanged file's date, so that the block is not laid out again
  if {[file exists $target] && ![catch {exec cmp -s $target.new $target}]} {
    file delete $target.new
    puts "pnr: $block unchanged, [llength $wanted] modules"
  } else {
    file rename -force $target.new $target
    puts "pnr: $block written, [llength $wanted] modules"
  }
}
close $netlist
