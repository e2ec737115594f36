# Calibration layout

# Lay the unit out whole, with its eight gain bank macros in one column of
# facing pairs in the middle of the die. Laid out alone, the banks brought 640
# bits of rd_gain out to the side edges, and global routing overflowed in the
# side channels. Whole, the calibration datapath sits on both sides of the
# column and takes the gains from the channels between the pairs.
include $(SRC)/syn/pnr/tcj_lut_banks_column.mk
ifneq ($(TCJ_BUILD),small)
$(error tcj_cal: a die size is given for the smallest build only)
endif

# Size the die for about 25% utilization of the core beside the column, and
# widen the channels between the pin edges of a pair to 120 um. On a 1.6 mm
# die with 60 um channels global routing overflowed on 4,700 routing cells,
# nearly all vertical and over the macros, on the gain banks' own nets (the
# read data and its selects), which can only pass the column through the side
# channels. On this die with 90 um channels 136 horizontal overflows were left
# after 20 iterations, all where the channels open to the sides. With 120 um
# channels about 60 were still left after 20 iterations, in the mouths of the
# second channel from the bottom, so this floorplan does not yet route.
export TCJ_MACRO_CHANNEL = 120
export DIE_AREA = 0 0 1900.32 1900.08
export CORE_AREA = 20.16 22.68 1880.16 1877.40

# Bring the pins out on every edge, because the column leaves room above and
# below it
export PLACE_PINS_ARGS =
