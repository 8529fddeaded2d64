# Times in ps, capacitances in fF (ASAP7)
set clock_period 2778
set input_max [expr {0.40 * $clock_period}]
set input_min 30
set output_max [expr {0.40 * $clock_period}]
set output_min 0

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

# PORTS
set inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $inputs
set_load 4 [all_outputs]

# EXCEPTIONS
# rst_n only reaches the asynchronous set and clear pins of the two-flop reset synchronizer,
# whose release is taken on the clock, so no timed path starts at the port.
set_false_path -from [get_ports rst_n]
