# Hold repair after the clock tree, without the buffer cap of the first repair pass. The 60 ps
# uncertainty also applies to hold, so most short register-to-register paths take buffers, and a
# capped pass was seen to stop short on the AXI port and the register file.
# A unit whose ports feed registers directly (the DFI mux) needs more buffers than one call may
# add, and a call that reaches its cap ends in an error. The repair is therefore repeated while
# hold is short, at most three times, and the cap is not treated as a failure.
for {set pass 0} {$pass < 3} {incr pass} {
  if {[catch {repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100} message]} {
    puts "hold repair pass $pass stopped: $message"
  }
  if {[worst_slack -min] >= 0} {
    break
  }
}
detailed_placement
check_placement
