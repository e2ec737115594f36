# Jet seed remainder layout

# Size the die for the pins, not the cells. The cut leaves 139 cells (the ring
# closure and the select decode) and 3,077 port bits, and at two-track spacing
# on two layers each way a 432 um square holds about 3,850 pins.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 432.00 432.18
export CORE_AREA = 20.16 22.68 411.84 409.50
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
