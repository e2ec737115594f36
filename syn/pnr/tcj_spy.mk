# Spy buffer layout

# Keep the default 40 um halo around the twenty SRAM macros. Every macro
# brings about 200 signal pins out on one long edge, and a 20 um halo left too
# few tracks in the channels between stacked macros.
export CORE_UTILIZATION = 35
