# Tau sorter network layout

# Spread the network to 30% utilization and pad its cells as in the jet
# sorter. The bitonic levels exchange slots up to half the network apart, so
# the wires between two levels cross the block.
export CORE_UTILIZATION = 30
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
