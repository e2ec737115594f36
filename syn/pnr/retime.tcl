# Routed block timing on the current budgets

source $::env(SCRIPTS_DIR)/load.tcl
set block $::env(DESIGN_NAME)
set report_file $::env(RETIME_REPORT)
file delete $report_file

# Find the worst max or min path at one corner, as its slack (ns), start
# and end, or none
proc tcj_worst_path {path_delay corner} {
  set path_end [lindex [find_timing_paths -path_delay $path_delay -corner $corner \
    -sort_by_slack -group_path_count 1] 0]
  if {$path_end eq ""} {
    return none
  }
  return [list [format %.3f [get_property $path_end slack]] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

# Load the corners and the routed database as the final report does
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
log_cmd read_db {*}[hier_options] $::env(RETIME_ODB)
if {[ord::get_db_block] eq "NULL" || [[ord::get_db_block] getName] ne $block} {
  error "retime: $::env(RETIME_ODB) holds no block $block"
}

# List the signal ports of the routed block
set ports_file [file rootname $report_file].ports
file delete $ports_file
set channel [open $ports_file.new w]
foreach bterm [[ord::get_db_block] getBTerms] {
  if {[$bterm getSigType] ni {POWER GROUND}} {
    puts $channel "[string map {\\ {}} [$bterm getName]] [string tolower [$bterm getIoType]]"
  }
}
close $channel
file rename -force $ports_file.new $ports_file

# Count the fragment ports that the routed block lacks
# The constraint file sources the fragment by the block name, and a port
# renamed since the layout would only warn there.
set fragment none
set fragment_ports 0
set fragment_missing 0
if {[info exists ::env(TCJ_BUDGET_DIR)]} {
  set path [file join $::env(TCJ_BUDGET_DIR) $block.sdc]
  if {[file exists $path]} {
    set fragment [file normalize $path]
    set channel [open $fragment]
    set names [dict create]
    foreach line [split [read $channel] "\n"] {
      if {[regexp {\[get_ports \{([^\}]+)\}\]} $line -> name]} {
        dict set names $name 1
      }
    }
    close $channel
    foreach name [dict keys $names] {
      incr fragment_ports
      if {[llength [get_ports -quiet $name]] == 0} {
        puts "retime: fragment port $name is not in the routed block"
        incr fragment_missing
      }
    }
  }
}

# Read the constraints afresh, with the fragment of the budget folder
log_cmd read_sdc $::env(SDC_FILE)
if {[file exists $::env(PLATFORM_DIR)/derate.tcl]} {
  log_cmd source $::env(PLATFORM_DIR)/derate.tcl
}
if {[env_var_exists_and_non_empty LAYER_PARASITICS_FILE]} {
  log_cmd source $::env(LAYER_PARASITICS_FILE)
} else {
  log_cmd source $::env(PLATFORM_DIR)/setRC.tcl
}
if {[env_var_equals LIB_MODEL CCS]} {
  set_delay_calculator prima
}
set_propagated_clock [all_clocks]

# Extract the routed wires with the platform rules
define_process_corner -ext_model_index 0 X
log_cmd extract_parasitics -ext_model_file $::env(RCX_RULES)
set spef $::env(RESULTS_DIR)/retime.spef
log_cmd write_spef $spef
log_cmd read_spef $spef
file delete $block.totCap

# Write the worst setup and hold slack of each corner
set lines [list "design $block" "database [file normalize $::env(RETIME_ODB)]" \
  "fragment $fragment" "fragment ports $fragment_ports missing $fragment_missing"]
foreach corner $::env(CORNERS) {
  foreach {check path_delay} {setup max hold min} {
    set path [tcj_worst_path $path_delay $corner]
    puts "retime: $block $corner corner $check slack [lindex $path 0] ns"
    lappend lines "corner $corner $check worst slack [lindex $path 0]"
    if {$path ne "none"} {
      lappend lines "corner $corner $check worst path from [lindex $path 1] to [lindex $path 2]"
    }
  }
}
lappend lines complete
set channel [open $report_file.new w]
puts $channel [join $lines "\n"]
close $channel
file rename -force $report_file.new $report_file
