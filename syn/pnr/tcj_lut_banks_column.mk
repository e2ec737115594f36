# Lookup table bank macros

# Place the macros in one column of facing pairs with 40 um side channels
# Each macro brings its signal pins out on its lower long edge and obstructs
# Metal1 to Metal4 over its whole area, so only the side channels carry nets
# from one channel to the next.
export MACRO_PLACEMENT_TCL = $(SRC)/syn/pnr/tcj_lut_banks_macros.tcl
export TCJ_MACRO_CHANNEL = 60
export TCJ_MACRO_GAP = 8
export TCJ_MACRO_HALO = 4
export CORE_UTILIZATION =

# Shrink the automatic placer's halo, which it checks around the fixed macros
# before it finds that none is left to place
export MACRO_PLACE_HALO = 2 2

# Keep the pins off the top and bottom edges, which only the back edges of
# the outer macros face
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:*
