# Jet seed remainder layout

# Size the die for the pins, not the cells. The cut leaves 83 cells (the
# select decode) and 322 port bits. At two-track spacing on two layers each
# way a 200 um square holds about 1,800 pins, and its core is as small as the
# power ring allows.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 200.16 200.34
export CORE_AREA = 20.16 22.68 180.00 177.66
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
