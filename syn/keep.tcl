# Hierarchy kept through synthesis

set modules [split [string trim [tee -q -s result.string select -list-mod =*]] "\n"]

# Keep every module but the small arithmetic helpers, which flatten into their parents
set flattened {tcj_csa tcj_egc_margin tcj_csr_cnt tcj_sum_cpa tcj_sum_marks tcj_ram_sp}
foreach module $modules {
  set base [lindex [split $module "\$"] 0]
  if {[string match tcj_* $base] && [lsearch -exact $flattened $base] < 0} {
    setattr -mod -set keep_hierarchy 1 =$module
  }
}

# Keep each triplicated register copy and its voter
setattr -mod -set keep_hierarchy 1 tcj_tmr*
