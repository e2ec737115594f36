# Unit boundary netlist
hierarchy -check -top tcj_top
proc

# Keep the units, flatten everything below them
setattr -mod -unset keep_hierarchy
setattr -mod -set keep_hierarchy 1 tcj_top/c:* %M
flatten
memory_collect

# Fold constants, so masks with constant bits read as wiring
opt_expr -fine
opt_clean -purge
