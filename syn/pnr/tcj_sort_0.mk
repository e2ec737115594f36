# Tau sorter layout

# Lay the sorter out whole, spread and padded as its merge. Cut at the network
# and the merge, the inputs from the network ran straight into registers of the
# remainder, where the hold repair took the time that setup needed. Whole, the
# network's outputs stay inside the block.
export CORE_UTILIZATION = 25
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
