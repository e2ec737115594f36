# Jet finder remainder layout

# Place the six macros of the jet gain banks in one column, as in their own
# layout. The gain banks stay in the remainder, because at the smallest build
# they hold fewer cells than a sub-module needs to leave it.
include $(SRC)/syn/pnr/tcj_lut_banks_column.mk

# Fill the core with the column and widen its side channels to 100 um. With
# core to spare above and below the column, the placer put most cells and the
# connected pins there, and the global router could not bring their nets into
# the channels between the macros.
export DIE_AREA = 0 0 1024.80 657.72
export CORE_AREA = 20.16 22.68 1004.64 635.04

# Bring the port bits out on all four edges, two layers each way, where about
# 7,300 pins fit at two-track spacing. The cut left 5,136 of them, of which
# 774 stay once the inputs that nothing reads and the repeated output bits are
# dropped.
export PLACE_PINS_ARGS =
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4

# Repair timing again on the routed wires, as the spy does
# (syn/pnr/route_hold.tcl). The repair after global routing left the flop to
# SRAM macro paths of the gain banks above zero on estimated wires, and the
# fourth run ended 0.155 ns short of hold at the slow corner once routed.
export POST_DETAIL_ROUTE_TCL = $(SRC)/syn/pnr/route_hold.tcl
export TCJ_ROUTE_HOLD_MARGIN = 0.1
