# SRAM macro columns

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]

proc tcj_um {name} {
  return [expr {round($::env($name) * [[ord::get_db_tech] getDbUnitsPerMicron])}]
}

# Read the channel between the pin edges of a pair, the gap between the back
# edges of two pairs, the channel between columns and the blockage along a
# pin edge
set channel [tcj_um TCJ_MACRO_CHANNEL]
set gap [tcj_um TCJ_MACRO_GAP]
set spine 0
if {[llength $macro_columns] > 1} {
  set spine [tcj_um TCJ_MACRO_SPINE]
}
set pin_halo [tcj_um TCJ_MACRO_HALO]
set edge_halo [expr {2 * $dbu}]

# Align the macro pins with the Metal2 tracks and routing tiles
source [file join [file dirname [info script]] tcj_macro_pins.tcl]

# Stack each column of macro_columns from the bottom up in pairs
# The lower macro of a pair is mirrored (MX), so that both face the channel
# between them with their pin edges, and pairs stand back to back. The macros
# obstruct Metal1 to Metal4 over their whole area, so no wire crosses them
# vertically, and the channels beside and between the columns carry every net
# from one channel to the next.
set width 0
foreach column $macro_columns {
  foreach inst $column {
    set width [expr {max($width, [[$inst getMaster] getWidth])}]
  }
}
set rows {}
set backs {}
set column_height 0
set column_index 0
foreach column $macro_columns {
  set cursor 0
  for {set index 0} {$index < [llength $column]} {incr index 2} {
    set lower [lindex $column $index]
    set upper [lindex $column [expr {$index + 1}]]
    if {$upper eq ""} {
      set upper $lower
      set lower ""
    }

    # Put the pins of the mirrored macro 1.5 um above a tile edge
    set top $cursor
    if {$lower ne ""} {
      set height [[$lower getMaster] getHeight]
      set top [tcj_round_up [expr {$cursor + $height}] $gcell $pin_inset]
      lappend rows $lower MX $column_index [expr {$top - $height}]
      if {$index > 0} {
        lappend backs $column_index [expr {$cursor - $gap}] [expr {$top - $height}]
      }
      set top [expr {$top + $channel}]
    }

    # Put the pins of the upright macro 1.5 um below a tile edge
    set bottom [tcj_round_up $top $gcell [expr {$gcell - $pin_inset}]]
    lappend rows $upper R0 $column_index $bottom
    set cursor [expr {$bottom + [[$upper getMaster] getHeight] + $gap}]
  }
  set column_height [expr {max($column_height, $cursor - $gap)}]
  incr column_index
}

# Move the columns to the middle of the core, vertically by whole tiles
set group_width [expr {$column_index * $width + ($column_index - 1) * $spine}]
set group_left [expr {[$core xMin] + ([$core dx] - $group_width) / 2}]
set shift [expr {(([$core yMin] + ([$core dy] - $column_height) / 2) / $gcell) * $gcell}]
if {$shift < [$core yMin]} {
  incr shift $gcell
}
if {$shift < [$core yMin] || $shift + $column_height > [$core yMax] || $group_width > [$core dx]} {
  error "macros: columns of [expr {double($group_width) / $dbu}] by\
    [expr {double($column_height) / $dbu}] um do not fit the core"
}

# Place each macro on the track offset of its pins and fix it
foreach {inst orient column_index y} $rows {
  set master [$inst getMaster]
  if {![info exists offset($master)]} {
    set offset($master) [tcj_pin_offset $master $pin_layer $track_step]
  }
  set x [expr {$group_left + $column_index * ($width + $spine) + ($width - [$master getWidth]) / 2}]
  set x [tcj_round_up $x $track_step [expr {($track_origin + $offset($master)) % $track_step}]]
  set y [expr {$y + $shift}]
  $inst setOrient $orient
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  puts "macros: [$inst getName] $orient at [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]"

  # Keep cells off the pin edge and the other edges
  # The blockages are strips around the macro, because the automatic placer
  # counts a blockage over a macro as area lost twice.
  set box [$inst getBBox]
  if {$orient eq "R0"} {
    set below $pin_halo
    set above $edge_halo
  } else {
    set below $edge_halo
    set above $pin_halo
  }
  set left [expr {[$box xMin] - $edge_halo}]
  set right [expr {[$box xMax] + $edge_halo}]
  odb::dbBlockage_create $block $left [expr {[$box yMin] - $below}] $right [$box yMin]
  odb::dbBlockage_create $block $left [$box yMax] $right [expr {[$box yMax] + $above}]
  odb::dbBlockage_create $block $left [$box yMin] [$box xMin] [$box yMax]
  odb::dbBlockage_create $block [$box xMax] [$box yMin] $right [$box yMax]
}

# Keep cells out of the gaps between pairs, which only side channels reach
foreach {column_index bottom top} $backs {
  set left [expr {$group_left + $column_index * ($width + $spine)}]
  odb::dbBlockage_create $block [expr {$left - 2 * $edge_halo}] [expr {$bottom + $shift}] \
    [expr {$left + $width + 2 * $edge_halo}] [expr {$top + $shift}]
}
