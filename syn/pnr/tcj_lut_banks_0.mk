# Lookup table bank layout

# Leave room for the macros' default 40 um halo. Every macro brings about 200
# signal pins out on one long edge, and a 20 um halo left too few tracks in the
# channels between stacked macros.
export CORE_UTILIZATION = 30
