# Calibration bank layout

# Leave wide channels between the eight macros. Every macro brings about 200
# signal pins out on one long edge, and at 30% utilization global routing
# overflowed in the channels between stacked macros.
export CORE_UTILIZATION = 20
export MACRO_PLACE_HALO = 60 60
