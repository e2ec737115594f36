# e/gamma remainder layout

# Bring the pins out on two layers each way, one track apart, at 30%
# utilization. The cut leaves 13,725 port bits for 28,000 cells (the box and
# the 16 cluster slots sit outside), about twice what one layer at the default
# two-track spacing holds around the core.
export CORE_UTILIZATION = 30
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
