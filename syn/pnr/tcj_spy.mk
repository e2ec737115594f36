# Spy buffer layout

# Place the SRAM macros in one column of facing pairs
# Each macro brings its signal pins out on its lower long edge and obstructs
# Metal1 to Metal4 over its whole area, so the column leaves a channel of
# logic between the pin edges of each pair and side channels for the nets
# that pass from one channel to the next.
export MACRO_PLACEMENT_TCL = $(SRC)/syn/pnr/tcj_spy_macros.tcl
export TCJ_MACRO_CHANNEL = 90
export TCJ_MACRO_GAP = 8
export TCJ_MACRO_HALO = 4

# Shrink the automatic placer's halo, which it checks around the fixed macros
# before it finds that none is left to place
export MACRO_PLACE_HALO = 2 2

# Size the die for the column with 60 um side channels
# The small build holds 12 macros of 256 words (8 lanes and 4 frame columns),
# the default build 16 of 256 words and 4 of 64 words.
export CORE_UTILIZATION =
ifeq ($(TCJ_BUILD),small)
export DIE_AREA = 0 0 945.12 2097.90
export CORE_AREA = 20.16 22.68 924.96 2075.22
else
export DIE_AREA = 0 0 945.12 3243.24
export CORE_AREA = 20.16 22.68 924.96 3220.56
endif

# Keep the pins off the top and bottom edges, which only the back edges of
# the outer macros face
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:*
export PLACE_DENSITY = 0.50
