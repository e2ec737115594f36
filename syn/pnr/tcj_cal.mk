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

# Size the die for about 40% utilization of the core beside the column. The
# column takes about 790 by 780 um, and the cells about 760,000 um².
export DIE_AREA = 0 0 1600.32 1600.20
export CORE_AREA = 20.16 22.68 1580.16 1577.52

# Bring the pins out on every edge, because the column leaves room above and
# below it
export PLACE_PINS_ARGS =
