# Hierarchy kept through synthesis

# List the modules of the design
proc design_modules {} {
  return [split [string trim [tee -q -s result.string select -list-mod =*]] "\n"]
}

# Name a module's source, dropping its instance path
proc source_of {module} {
  return [lindex [split $module "\$"] 0]
}

# Give private names a per-module enumeration, so identical modules dump alike
set modules [design_modules]
foreach module $modules {
  if {[string match tcj_* $module]} {
    yosys rename -enumerate =$module
  }
}

# Merge modules that elaborated alike under their instance names. read_slang
# gives every instance a module of its own, so the 32 cluster slots and the
# carry-save trees would each be mapped once per instance. A module merges into
# the first one of the same base name whose text matches, and parents match
# once their children have merged, so this repeats until nothing merges.
set merged_total 0
while 1 {
  set modules [design_modules]
  array unset first_of
  set merges {}
  foreach module $modules {
    if {![string match tcj_* $module]} {
      continue
    }
    set text [tee -q -s result.string dump =$module]
    regsub -line {^module .*$} $text {} body
    regsub -line {^autoidx .*$} $body {} body
    set key "[source_of $module]|$body"
    if {[info exists first_of($key)]} {
      lappend merges $module $first_of($key)
    } else {
      set first_of($key) $module
    }
  }
  if {[llength $merges] == 0} {
    break
  }
  foreach {module kept} $merges {
    chtype -map $module $kept
    delete =$module
    incr merged_total
  }
}
puts "keep: merged $merged_total modules into identical ones"

# Name each remaining module after its source, numbering the variants
set modules [design_modules]
array unset variants
foreach module $modules {
  if {[string match tcj_* $module]} {
    lappend variants([source_of $module]) $module
  }
}
foreach base [array names variants] {
  set index 0
  foreach module $variants($base) {
    set name $base
    if {[llength $variants($base)] > 1} {
      set name ${base}_$index
    }
    incr index
    if {$name ne $module} {
      yosys rename $module $name
      chtype -map $module $name
    }
  }
}

# Keep every module but the small arithmetic helpers, which flatten into their parents
set modules [design_modules]
set flattened {tcj_csa tcj_egc_margin tcj_csr_cnt tcj_sum_cpa tcj_sum_marks tcj_ram_sp}
foreach module $modules {
  regsub {_[0-9]+$} $module {} base
  if {[string match tcj_* $base] && [lsearch -exact $flattened $base] < 0} {
    setattr -mod -set keep_hierarchy 1 =$module
  }
}

# Keep each triplicated register copy and its voter
setattr -mod -set keep_hierarchy 1 tcj_tmr*
