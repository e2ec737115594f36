# e/gamma remainder layout

# Bring the pins out on two layers each way, at 15% utilization. The cut
# leaves 12,413 port bits for 28,239 cells (the box and the 16 cluster slots
# sit outside), about three times what one layer holds around a core at the
# default utilization. Pins one track apart broke the spacing rule next to the
# clock pin, so they keep the default two-track spacing.
export CORE_UTILIZATION = 15
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
