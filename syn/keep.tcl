# Hierarchy kept through synthesis

set top $::env(DESIGN_NAME)
set modules [split [string trim [tee -q -s result.string select -list-mod =*]] "\n"]

# Keep each unit below the top level as its own module
foreach module $modules {
  if {[regexp "^\[^\$\]+\\\$[string map {. \\.} $top]\\.\[^.\]+\$" $module]} {
    setattr -mod -set keep_hierarchy 1 =$module
  }
}

# Keep each triplicated register copy and its voter
setattr -mod -set keep_hierarchy 1 tcj_tmr*
