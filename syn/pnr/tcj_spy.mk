# Spy buffer layout

# Place the SRAM macros in two columns of facing pairs
# Each macro brings its signal pins out on its lower long edge and obstructs
# Metal1 to Metal4 over its whole area. The columns leave a channel of logic
# between the pin edges of each pair, and a 160 um channel between them and
# 60 um channels beside them carry the nets from one channel to the next.
# With one column the nets between channels overflowed the side channels.
export MACRO_PLACEMENT_TCL = $(SRC)/syn/pnr/tcj_spy_macros.tcl
export TCJ_MACRO_CHANNEL = 110.4
export TCJ_MACRO_GAP = 8
export TCJ_MACRO_SPINE = 160
export TCJ_MACRO_HALO = 4

# Shrink the automatic placer's halo, which it checks around the fixed macros
# before it finds that none is left to place
export MACRO_PLACE_HALO = 2 2

# Size the die for the columns
# The small build holds 12 macros of 256 words (8 lanes and 4 frame columns),
# the default build 16 of 256 words and 4 of 64 words.
export CORE_UTILIZATION =
ifeq ($(TCJ_BUILD),small)
export DIE_AREA = 0 0 1889.28 1134.00
export CORE_AREA = 20.16 22.68 1869.12 1111.32
else
export DIE_AREA = 0 0 1889.28 1742.58
export CORE_AREA = 20.16 22.68 1869.12 1719.90
endif

# Keep the pins on the left and right edges and where the top and bottom
# edges face the channel between the columns
export PLACE_PINS_ARGS = -exclude top:0-875 -exclude top:1015-1890 \
  -exclude bottom:0-875 -exclude bottom:1015-1890

# Spread the cells to 45% density. At 50% and 55% the global placement before
# the pins are placed diverged on the two columns.
export PLACE_DENSITY = 0.45
