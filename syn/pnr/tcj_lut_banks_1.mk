# Calibration RAM banks layout

# Stack the eight SRAM macros in one column with a narrower halo, because
# their pins sit on one long edge only
export MACRO_PLACE_HALO = 20 20
