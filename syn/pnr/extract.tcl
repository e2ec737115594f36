# Block netlists for layout

yosys -import

# Read the cell libraries as black boxes, then the whole netlist once
foreach lib $::env(PNR_LIBS) {
  read_liberty -lib $lib
}
read_verilog $::env(PNR_NETLIST)
design -save full

# Write each block with its sub-modules, and keep an unchanged file's date so
# that the block is not laid out again
foreach block $::env(PNR_BLOCKS) {
  design -load full
  hierarchy -top $block
  set target $::env(PNR_OUT)/$block.v
  write_verilog -noattr $target.new
  if {[file exists $target] && ![catch {exec cmp -s $target.new $target}]} {
    file delete $target.new
    puts "pnr: $block unchanged"
  } else {
    file rename -force $target.new $target
    puts "pnr: $block written"
  }
}
