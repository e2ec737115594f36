# Spy buffer layout

# Place the SRAM macros in two columns of facing pairs
# Each macro brings its signal pins out on its lower long edge and obstructs
# Metal1 to Metal4 over its whole area. The columns leave a channel of logic
# between the pin edges of each pair, and a 180 um channel between them and
# 90 um channels beside them carry the nets from one channel to the next.
# With one column the nets between channels overflowed the side channels.
# Global routing ended with 2 overflows on Metal4 when these channels were
# 160 um and 60 um wide. Only they carry Metal2 and Metal4 past the macros,
# so the die was widened by 80 um and all of it went to them. At the smallest
# build a later netlist overflowed again with 180 um and 90 um, so the die
# there is 120 um wider still.
export MACRO_PLACEMENT_TCL = $(SRC)/syn/pnr/tcj_spy_macros.tcl
export TCJ_MACRO_CHANNEL = 110.4
export TCJ_MACRO_GAP = 8
ifeq ($(TCJ_BUILD),small)
export TCJ_MACRO_SPINE = 220
else
export TCJ_MACRO_SPINE = 180
endif
export TCJ_MACRO_HALO = 4

# Shrink the automatic placer's halo, which it checks around the fixed macros
# before it finds that none is left to place
export MACRO_PLACE_HALO = 2 2

# Size the die for the columns
# The small build holds 12 macros of 256 words (8 lanes and 4 frame columns),
# the default build 16 of 256 words and 4 of 64 words.
export CORE_UTILIZATION =
ifeq ($(TCJ_BUILD),small)
export DIE_AREA = 0 0 2089.44 1134.00
export CORE_AREA = 20.16 22.68 2069.28 1111.32
else
export DIE_AREA = 0 0 1969.44 1742.58
export CORE_AREA = 20.16 22.68 1949.28 1719.90
endif

# Keep the pins on the left and right edges and where the top and bottom
# edges face the channel between the columns
ifeq ($(TCJ_BUILD),small)
export PLACE_PINS_ARGS = -exclude top:0-945 -exclude top:1145-2090 \
  -exclude bottom:0-945 -exclude bottom:1145-2090
else
export PLACE_PINS_ARGS = -exclude top:0-905 -exclude top:1065-1970 \
  -exclude bottom:0-905 -exclude bottom:1065-1970
endif

# Spread the cells to 45% density. At 50% and 55% the global placement before
# the pins are placed diverged on the two columns.
export PLACE_DENSITY = 0.45

# Repair the routed and extracted design again, and route the changed nets
# again (syn/pnr/route_hold.tcl). The repair after global routing left the
# flop to SRAM macro paths 0.2 ns above zero on estimated wires, and 41 of
# them ended up to 0.217 ns short once routed. A hold uncertainty at the macro
# clock pins cannot take its place, because the final report applies it too.
# The hold margin of 0.1 ns covers the estimate of the rerouted nets, which at
# 0.05 ns left a path 0.019 ns above zero.
#
# The same repair buffers nets beyond the library's slew and load limits. The
# window read net from a column select gate (nand3_1) of u_in runs between the
# macro columns, and after detailed routing it carried 0.57 pF with a 7.7 ns
# slew, 1.5 ns slower than on estimated wires, so setup missed by 0.884 ns.
# Tightening those limits for every repair instead (SLEW_MARGIN 60 and
# CAP_MARGIN 50) added 806 buffers at placement, and global routing did not
# converge.
export POST_DETAIL_ROUTE_TCL = $(SRC)/syn/pnr/route_hold.tcl
export TCJ_ROUTE_HOLD_MARGIN = 0.1

# Keep the output port buffers instead of the delay cells of
# syn/pnr/output_ports.tcl. With the delay cell, 0.97 ns at the slow corner,
# the output lane.play_word[265] reached its port 4.13 ns after the edge
# against the 4.0 ns of the unit budget. Hold at the outputs is left to the
# repair on the routed wires below.
export POST_GLOBAL_PLACE_TCL =

# Leave the repairs after global routing to the repair on the routed wires.
# Their 67 hold buffers overflowed the channels between the macros, and the
# flow's incremental route after them stops at any overflow (GRT-0232).
export SKIP_INCREMENTAL_REPAIR = 1

# Repair setup to 0.1 ns before routing. Without the margin the frame spy's
# row address reached its macro 0.003 ns late once routed, after the routed
# repair's buffering stopped on ODB-1200 and only sizing was left.
export SETUP_SLACK_MARGIN = 0.1
