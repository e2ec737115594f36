# Jet sorter layout

# Spread the sorter to 25% utilization, and pad every cell by two sites on each
# side in global placement and one in detailed placement. The merge is a
# crossbar of compare-selects with few flops, and at 40% with abutted cells the
# detailed router still left 5,851 violations after its second pass.
export CORE_UTILIZATION = 25
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
