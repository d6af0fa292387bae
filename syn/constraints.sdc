set clock_period 1876
set clock_port [get_ports clk]

create_clock -name clk -period $clock_period $clock_port

# PORT DELAYS
# The SoC logic beyond each port is given 30% of the period. The minimum
# delays stand for a flop and a short wire on that side.
#
# The port delays are referenced to the ideal clock, but once the clock is
# propagated the registers on both sides of a port sit behind their own clock
# trees. The neighbouring unit's tree is taken to be as long as this one's,
# so the delays are moved by the design's own clock latency at the slow
# corner, which the config gives as BZ_CLOCK_LATENCY (about 200 ps for a
# unit of 30,000 cells). Without it, every register loaded straight from an
# input fails hold by roughly the insertion delay, and the hold repair runs
# out of buffers on the wide data inputs.
set io_clock_latency $::env(BZ_CLOCK_LATENCY)
set input_max [expr {0.30 * $clock_period + $io_clock_latency}]
set input_min [expr {0.05 * $clock_period + $io_clock_latency}]
set output_max [expr {0.30 * $clock_period - $io_clock_latency}]
set output_min [expr {0.05 * $clock_period - $io_clock_latency}]

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
