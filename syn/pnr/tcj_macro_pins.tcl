# SRAM macro pin alignment

# Read the vertical track grid of the pin layer
# Every signal pin of the SRAM macros is a Metal2 rectangle on the lower edge.
set pin_layer [[ord::get_db_tech] findLayer Metal2]
set grid_x [[[ord::get_db_block] findTrackGrid $pin_layer] getGridX]
set track_origin [lindex $grid_x 0]
set track_step [expr {[lindex $grid_x 1] - $track_origin}]

# Global routing tiles are 15 Metal2 tracks, counted from the die origin.
# Each pin edge is placed 1.5 um inside the tile that holds its pins, so that
# the macro takes little of that tile's capacity.
set gcell [expr {15 * $track_step}]
set pin_inset [expr {round(1.5 * [[ord::get_db_tech] getDbUnitsPerMicron])}]

# Find the offset from the track grid that puts the most pins on a track
# The pins stand at no common pitch, so about a third of them stay off the
# Metal2 tracks whatever the offset. The offset is chosen to put a track
# through as many pins as possible, and then through their middle.
proc tcj_pin_offset {master pin_layer track_step} {
  set spans {}
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box getTechLayer] eq $pin_layer} {
          lappend spans [$box xMin] [$box xMax]
        }
      }
    }
  }
  set wire [expr {[$pin_layer getWidth] / 2}]
  set best_offset 0
  set best_score -1
  for {set offset 0} {$offset < $track_step} {incr offset 5} {
    set crossed 0
    set centred 0
    foreach {low high} $spans {
      set track [expr {(($low + $offset + $track_step - 1) / $track_step) * $track_step}]
      if {$track <= $high + $offset} {
        incr crossed
      }
      set track [expr {(($low + $offset + $wire + $track_step - 1) / $track_step) * $track_step}]
      if {$track <= $high + $offset - $wire} {
        incr centred
      }
    }
    set score [expr {$crossed * 1000 + $centred}]
    if {$score > $best_score} {
      set best_score $score
      set best_offset $offset
      set best_crossed $crossed
    }
  }
  puts "macros: [$master getName] has $best_crossed of [expr {[llength $spans] / 2}] pins on\
    Metal2 tracks at offset [expr {double($best_offset) / [[ord::get_db_tech] getDbUnitsPerMicron]}] um"
  return $best_offset
}

# Round a coordinate up to the next one that leaves the given remainder
proc tcj_round_up {value pitch remainder} {
  set base [expr {$value - $remainder}]
  return [expr {(($base + $pitch - 1) / $pitch) * $pitch + $remainder}]
}
