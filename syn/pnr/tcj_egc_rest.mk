# e/gamma remainder layout

# Size the die for the pins and the cells at about 40% utilization. The cut
# leaves 28,243 cells and, once the inputs that nothing reads and the output
# bits that repeat another port are dropped, 6,908 port bits (1,558 in, 5,350
# out), where 12,413 had held the die at 15% utilization, about 1.6 mm square,
# and detailed routing did not finish in any of three runs. The die is wider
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
# 1.0 ns, so those outputs need delay of their own, and the repair after
# global routing saw the fast corner's clock tree slower than it is once
# routed. The first run with these budgets ended 0.074 ns short of hold at an
# output toward the box slices (u_box_lower), with 1.0 ns of setup to spare.
export POST_DETAIL_ROUTE_TCL = $(SRC)/syn/pnr/route_hold.tcl
export TCJ_ROUTE_HOLD_MARGIN = 0.1
