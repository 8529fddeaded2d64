# Hold repair after the clock tree, without the buffer cap of the first repair pass. The 60 ps
# uncertainty also applies to hold, so most short register-to-register paths take buffers, and a
# capped pass was seen to stop short on the AXI port and the register file.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
check_placement
