# Jet eta-sum remainder layout

# Size the die for the pins, not the cells. The cut leaves 53 cells of select
# decode and 4,749 port bits, and at two-track spacing on two layers each way
# a 660 um square holds about 5,900 pins.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 660.00 659.82
export CORE_AREA = 20.16 22.68 639.84 637.14
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
