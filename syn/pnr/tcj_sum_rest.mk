# Sums remainder layout

# Bring the pins out on two layers each way, at 20% utilization. The cut
# leaves 476 cells (the two sum trees and the CORDIC sit outside) and 1,578
# port bits, of which 195 stay once the inputs that nothing reads are dropped.
# Pins one track apart broke the spacing rule next to the clock pin, so they
# keep the default two-track spacing.
export CORE_UTILIZATION = 20
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4

# Repair hold to 0.1 ns above zero instead of 0.2 ns. Once the CORDIC takes
# its own request select, the block's own logic is mostly the sums' output
# registers, whose inputs come straight from the sub-modules' flops, and a
# buffer on each of its 388 input paths passes the repair's limit of 20% added
# cells in a block of a few hundred cells.
export HOLD_SLACK_MARGIN = 0.1
