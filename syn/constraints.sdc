set clock_period 1876
set clock_port [get_ports clk]

create_clock -name clk -period $clock_period $clock_port

# PORT DELAYS
# The SoC logic beyond each port is given 30% of the period. The minimum
# delays stand for a flop and a short wire on that side.
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
