# Tau sorter merge layout

# Spread the merge and pad its cells as in the jet sorter. Each entry of a
# centre is compared with every entry of the running list and of the two
# centres before it, and every entry feeds a select for each output position,
# so most of the wires cross the block.
export CORE_UTILIZATION = 25
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
