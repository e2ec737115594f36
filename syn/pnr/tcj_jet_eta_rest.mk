# Jet eta-sum remainder layout

# Size the die for the pins, not the cells. The cut leaves 53 cells of select
# decode and, once the inputs that nothing reads and the select bits repeated
# for every slice are dropped, 1,764 port bits. At two-track spacing on two
# layers each way a 300 um square holds about 2,700 pins.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 300.00 300.30
export CORE_AREA = 20.16 22.68 279.84 277.62
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
