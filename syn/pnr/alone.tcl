# Unit of the elaborated default build

yosys -import

# Keep the unit and the modules below it
read_rtlil $::env(PNR_ELAB)
set block $::env(PNR_BLOCK)
if {[llength [split [string trim [tee -q -s result.string select -list-mod =$block]] "\n"]] != 1} {
  error "pnr: no module $block in the default build"
}
hierarchy -check -top $block
opt_clean -purge
puts "pnr: $block has [llength [split [string trim [tee -q -s result.string select -list-mod =*]] "\n"]] modules"

write_rtlil $::env(PNR_OUT)
