# e/gamma sorter remainder layout

# The cut takes out the sorting network and the merge, and leaves their pins
# as ports around a few thousand cells, so the pins go on two layers each way
# at 20% utilization, as in the sums' remainder. Pins keep the default
# two-track spacing, because pins one track apart broke the spacing rule next
# to the clock pin of the sums' remainder.
export CORE_UTILIZATION = 20
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
