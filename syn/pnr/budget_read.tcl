# Shared setup of the budget timing scripts

# Stop unless every named environment variable is set
proc require_env {names} {
  foreach name $names {
    if {![info exists ::env($name)] || $::env($name) eq ""} {
      puts "pnr_budget: $name is not set"
      exit 1
    }
  }
}

# Read the cells and a netlist, and link its top
# OpenSTA alone reads no LEF, so lefs may be empty.
proc read_design {lefs libs netlist top} {
  foreach lef $lefs {
    read_lef $lef
  }
  foreach lib $libs {
    read_liberty $lib
  }
  read_verilog $netlist
  link_design $top
}

# Give the register and macro clock pins the latency of a block clock tree
# The ports keep none, because the unit budgets count from the clock edge at
# the block's clock pin.
proc set_block_latency {latency} {
  set clock_pins [all_registers -clock_pins]
  foreach macro [get_cells -quiet -filter "is_memory == 1" *] {
    lappend clock_pins {*}[get_pins -quiet -of_objects $macro -filter "is_clock == 1"]
  }
  set_clock_latency $latency $clock_pins
  return [llength $clock_pins]
}
