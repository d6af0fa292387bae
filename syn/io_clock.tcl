# The clock tree of a parent starts near the middle of its die, so the clock
# port is fixed at the middle of the bottom edge, the shortest way to the
# root. Pin placement keeps a fixed pin where it is.
lassign [ord::get_die_area] die_x0 die_y0 die_x1 die_y1
place_pin -pin_name clk -layer M5 \
  -location [list [expr {($die_x0 + $die_x1) / 2}] $die_y0] -force_to_die_boundary
