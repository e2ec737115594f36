# Calibration bank layout

# Place the eight 64-word macros in one column of facing pairs
include $(SRC)/syn/pnr/tcj_lut_banks_column.mk
ifeq ($(TCJ_BUILD),phi128)
$(error tcj_lut_banks_1: no die size for the ten macros of the N_PHI 128 build)
endif
export DIE_AREA = 0 0 904.80 861.84
export CORE_AREA = 20.16 22.68 884.64 839.16
