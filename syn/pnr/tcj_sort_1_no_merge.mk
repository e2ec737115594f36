# e/gamma sorter layout without its merge

# Spread the block to 30% utilization and pad its cells as in the sorting
# network, which holds most of its cells. Its 2,481 port bits are mostly the
# merge's inputs. The horizontal pins stay off Metal5, because two Metal5 pins
# on the left edge of the tau remainder came within the spacing rule of the
# power ring's via stacks, and the router cannot move a pin.
export CORE_UTILIZATION = 30
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
export IO_PLACER_H = Metal3
export IO_PLACER_V = Metal2 Metal4
