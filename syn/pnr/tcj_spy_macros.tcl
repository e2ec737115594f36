# Spy macro placement

# Sort the input spy macros by lane and the frame spy macros by column
set lanes {}
set columns {}
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {[regexp {g_lane\\?\[(\d+)\\?\]} $name -> lane]} {
    lappend lanes [list $lane $inst]
  } elseif {[regexp {u_frame.*g_col\\?\[(\d+)\\?\]} $name -> column]} {
    lappend columns [list $column $inst]
  } else {
    error "macros: no place for macro $name"
  }
}
set lanes [lmap entry [lsort -integer -index 0 $lanes] {lindex $entry 1}]
set columns [lmap entry [lsort -integer -index 0 $columns] {lindex $entry 1}]

# Put the frame spy in the middle of the column, between two halves of the lanes
set half [expr {[llength $lanes] / 2}]
set macro_order [concat [lrange $lanes 0 [expr {$half - 1}]] $columns [lrange $lanes $half end]]

source [file join [file dirname [info script]] tcj_macro_column.tcl]
