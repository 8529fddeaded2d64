# Times in ps, capacitances in fF (ASAP7)
set clock_period 2778
set input_max [expr {0.30 * $clock_period}]
set input_min 30
set output_max [expr {0.30 * $clock_period}]
set output_min 0
set config_max [expr {0.20 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

# Port delays refer to a virtual copy of the clock. Layout gives it the latency of the clock tree,
# because the neighbouring units launch and capture on the same tree.
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty 60 [get_clocks clk_ports]

# PORTS
# Port delays are a budget for a unit alone. Paths between units, including the feed-through
# ready signals, are timed whole by the synthesis of the top level. The unit reset comes from the
# synchronizer flop at the top, so it is timed like any other input (recovery and removal).
set inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk_ports $inputs
set_input_delay -min $input_min -clock clk_ports $inputs
set_output_delay -max $output_max -clock clk_ports [all_outputs]
set_output_delay -min $output_min -clock clk_ports [all_outputs]

# The configuration bus comes straight from register flops, so it only pays clock-to-output and a
# wire that may cross the die.
set config_inputs [get_ports -quiet cfg*]
if {[llength $config_inputs] > 0} {
  set_input_delay -max $config_max -clock clk_ports $config_inputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $inputs
set_load 4 [all_outputs]
