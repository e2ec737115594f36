# e/gamma sorter remainder layout

# The cut takes out the sorting network and the merge, and leaves their pins
# as ports around a few thousand cells, so the pins go on three layers at 15%
# utilization. Pins keep the default two-track spacing, because pins one track
# apart broke the spacing rule next to the clock pin of the sums' remainder.
# The horizontal pins stay off Metal5, because two Metal5 pins on the left
# edge of the tau remainder came within the spacing rule of the power ring's
# via stacks, and the router cannot move a pin.
export CORE_UTILIZATION = 15
export IO_PLACER_H = Metal3
export IO_PLACER_V = Metal2 Metal4
