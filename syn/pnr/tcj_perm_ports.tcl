# Reorderer output delay cells

# Drive every output through a delay cell instead of the port buffer. The
# clock tree is about 0.23 ns faster at the fast corner once routed and
# extracted than the placement and global-route estimates (0.31 ns against
# 0.54 ns to the leaves), because the estimate overstates the resistance of
# the long clock trunks. A register path sees the error at both ends, but an
# output is timed against the clock pin alone, so its hold slack falls by the
# whole amount after the last hold repair. The delay cell adds about 0.2 ns at
# the fast corner and 0.5 ns at the slow corner, against more than 2 ns of
# setup slack. The cells are swapped after global placement, because the
# placer removes every buffer before it buffers the ports.
set delay_cell sg13g2_dlygate4sd3_1
set swapped 0
foreach bterm [[ord::get_db_block] getBTerms] {
  if {[$bterm getIoType] ne "OUTPUT" || [$bterm getNet] eq "NULL"} {
    continue
  }

  # Swap the buffer that drives the port alone
  foreach iterm [[$bterm getNet] getITerms] {
    if {![$iterm isOutputSignal]} {
      continue
    }
    set instance [$iterm getInst]
    set master [[$instance getMaster] getName]
    if {[string match sg13g2_buf_* $master]} {
      replace_cell [$instance getName] $delay_cell
      incr swapped
    }
  }
}
puts "Replaced $swapped output port buffers with $delay_cell"
