set clock_period 1876
set clock_port [get_ports clk]

create_clock -name clk -period $clock_period $clock_port

# PORT DELAYS
# The SoC logic beyond each port is given 30% of the period.
#
# Every port delay is taken from the arrival of the clock at one flip-flop of
# the design, which stands for the neighbouring unit's tree: under ideal
# clocks that is the edge itself, and from clock tree synthesis on it is the
# design's own insertion delay at each corner. A fixed latency cannot follow
# the corners, because the flow reads one SDC for both.
#
# The minimum delays hold both sides of a connection to one figure. An output
# must not change until hold_credit after the clock arrives, and an input is
# assumed to hold exactly that long. The PDK's flip-flops take about 30 ps
# from clock to output at the fast corner, so a registered output meets it
# without buffers.
set hold_credit 20
set input_max [expr {0.30 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]

# The timing model of a unit is not a flip-flop, so bz_top, which holds only
# its units, keeps the ideal edge.
set reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if { [string match DFF* [get_property [get_cells -of_objects $pin] ref_name]] } {
    set reference [list -reference_pin $pin]
    break
  }
}

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_max -clock clk {*}$reference $data_inputs
set_input_delay -min $hold_credit -clock clk {*}$reference -add_delay $data_inputs
set_output_delay -max $output_max -clock clk {*}$reference [all_outputs]
set_output_delay -min [expr {-$hold_credit}] -clock clk {*}$reference -add_delay [all_outputs]
