# Reorderer layout

# Repair hold to 0.1 ns above zero instead of 0.2 ns. After the clock tree the
# 13,000 shift-register links of the delay lines have 0.10 to 0.15 ns of hold
# slack at the fast corner, and a buffer on each of them passes the repair's
# limit of 20% added cells before the real violations are fixed.
export HOLD_SLACK_MARGIN = 0.1
