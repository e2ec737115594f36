# Sums remainder layout

# Bring the pins out on two layers each way, one track apart, at 30%
# utilization. The cut leaves 1,678 port bits around 780 cells (the two sum
# trees and the CORDIC sit outside), more than one layer at the default
# two-track spacing holds around the core.
export CORE_UTILIZATION = 30
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
