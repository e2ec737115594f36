# Jet plateau tracker layout

# Repair timing again on the routed wires (syn/pnr/route_hold.tcl). Its first
# layout ended 0.147 ns short of setup on the path from the finder's objects
# (pay) straight through the lane select to lane_pay, and 0.058 ns short of
# hold at the fast corner from the kept-object register to lane_pay. With
# this repair it still misses, by 0.147 ns and 0.045 ns, because the setup
# path crosses the block against its share of the unit path.
export POST_DETAIL_ROUTE_TCL = $(SRC)/syn/pnr/route_hold.tcl
export TCJ_ROUTE_HOLD_MARGIN = 0.1
