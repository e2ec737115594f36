# e/gamma remainder layout

# Size the die for the pins and the cells at about 40% utilization. The cut
# leaves 28,231 cells and, once the inputs that nothing reads and the output
# bits that repeat another port are dropped, 7,540 port bits, where 12,413
# had held the die at 15% utilization, about 1.6 mm square, and detailed
# routing did not finish in any of three runs. The die is wider
# than tall, because the top and bottom edges take pins on two layers and the
# sides on one, and about 8,500 pins fit at two-track spacing.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 1520.64 922.32
export CORE_AREA = 20.16 22.68 1500.48 899.64

# Keep the side pins off Metal5, because Metal5 pins on the left edge of the
# tau sorter's remainder came within the spacing rule of the power ring's via
# stacks, and the router cannot move a pin
export IO_PLACER_H = Metal3
export IO_PLACER_V = Metal2 Metal4

# Repair hold again on the routed wires (syn/pnr/route_hold.tcl). The minimum
# delays of the outputs toward the box slices and the cluster slots reach
# 1.0 ns. After global routing the estimate puts the fast corner's clock at
# the leaves at 0.84 ns, where the routed tree takes 0.43 ns, and an output is
# timed against the clock pin alone, so the outputs lose about 0.4 ns of hold
# slack once routed. Without this repair 91 endpoints ended below 0.1 ns at
# the fast corner, the worst at -0.076 ns on an output toward the box slices.
# A larger margin before routing is not used, because it would also buffer
# about 4,200 register endpoints, whose launch and capture clocks move
# together.
export POST_DETAIL_ROUTE_TCL = $(SRC)/syn/pnr/route_hold.tcl
export TCJ_ROUTE_HOLD_MARGIN = 0.1

# Keep the output port buffers instead of delay cells (syn/pnr/output_ports.tcl).
# The e/gamma slots leave the tracker's lane flops through one gate here, and
# the delay cell took 0.85 ns of the 1.74 ns that the cut leaves this block
# on that path, which ended 0.110 ns short at the slow corner. Hold on the
# outputs is left to the repair on the routed wires above.
export POST_GLOBAL_PLACE_TCL =
