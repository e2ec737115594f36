# Spy buffer layout

# Leave room for the twenty SRAM macros and a narrower halo around them,
# because their pins sit on one long edge only
export CORE_UTILIZATION = 50
export MACRO_PLACE_HALO = 20 20
