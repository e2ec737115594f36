# Output port delay cells

# Drive every output through a delay cell instead of the port buffer. Once
# routed and extracted, the clock tree reaches the leaves about 0.23 ns sooner
# at the fast corner than the estimate of the last hold repair, and an output,
# timed against the clock pin alone, loses the whole difference. The swap runs
# after global placement, because the placer removes every buffer before it
# buffers the ports.
set delay_cell sg13g2_dlygate4sd3_1
set swapped 0
foreach bterm [[ord::get_db_block] getBTerms] {
  if {[$bterm getIoType] ne "OUTPUT" || [$bterm getNet] eq "NULL"} {
    continue
  }

  # Swap the port buffer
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
