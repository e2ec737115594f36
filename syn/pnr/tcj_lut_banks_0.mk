# Jet gain bank layout

# Place the six 64-word macros in one column of facing pairs
include $(SRC)/syn/pnr/tcj_lut_banks_column.mk
export DIE_AREA = 0 0 904.80 657.72
export CORE_AREA = 20.16 22.68 884.64 635.04
