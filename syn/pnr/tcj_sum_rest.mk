# Sums remainder layout

# Bring the pins out on two layers each way, at 20% utilization. The cut
# leaves 1,678 port bits around 780 cells (the two sum trees and the CORDIC sit
# outside), more than one layer holds around a core at the default
# utilization. Pins one track apart broke the spacing rule next to the clock
# pin, so they keep the default two-track spacing.
export CORE_UTILIZATION = 20
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
