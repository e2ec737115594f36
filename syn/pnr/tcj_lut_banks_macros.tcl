# Lookup table bank macro placement

# Pair each column of bank 0 with the same column of bank 1
# The datapath selects between the two banks bit by bit, so both macros of a
# column face the same channel.
set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_bank\\?\[(\d+)\\?\].*g_col\\?\[(\d+)\\?\]} $name -> bank column]} {
    error "macros: no place for macro $name"
  }
  lappend macros [list $column $bank $inst]
}
set macro_columns [list [lmap entry [lsort -integer -index 0 [lsort -integer -index 1 $macros]] {
  lindex $entry 2
}]]

source [file join [file dirname [info script]] tcj_macro_column.tcl]
