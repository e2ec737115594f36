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

# Give each of two columns half the lanes with half the frame spy in the middle
set quarter [expr {[llength $lanes] / 4}]
set half [expr {[llength $columns] / 2}]
set macro_columns {}
foreach part {0 1} {
  set first [expr {2 * $part * $quarter}]
  lappend macro_columns [concat \
    [lrange $lanes $first [expr {$first + $quarter - 1}]] \
    [lrange $columns [expr {$part * $half}] [expr {($part + 1) * $half - 1}]] \
    [lrange $lanes [expr {$first + $quarter}] [expr {$first + 2 * $quarter - 1}]]]
}

source [file join [file dirname [info script]] tcj_macro_column.tcl]
