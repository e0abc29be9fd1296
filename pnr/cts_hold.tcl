# Hold repair after the clock tree

# Repair hold again with a larger buffer budget. Every input bit that lands on a register
# misses hold by the clock tree latency less the 5% minimum input delay, and at the flow's
# 20% budget the repair stopped short on bw_rob.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 80 -verbose
detailed_placement
check_placement -verbose
