# Pin constraints, read at the end of floorplanning and again before pin placement
#
# The core clock enters at the middle of the bottom edge, below the centre of
# its tree. Left to the pin placer it landed in a corner, and the clock then
# spent about 360 ps more of buffered wire reaching the root, time that the
# output ports cannot spare because their budget counts from the clock edge
# at the pin.
#
# The placer keeps 1 um of the edge free on each side of the clock pin. It
# does not see that pin, and it put data pins on the tracks beside it, whose
# wires then ran along the clock pin closer than the M5 spacing rule allows.
set die [ord::get_die_area]
set clock_x [expr {([lindex $die 0] + [lindex $die 2]) / 2.0}]
place_pin -pin_name core_clk -layer M5 \
  -location [list $clock_x [lindex $die 1]] -pin_size {0.024 0.4} -force_to_die_boundary
exclude_io_pin_region \
  -region [format "bottom:%.3f-%.3f" [expr {$clock_x - 1.0}] [expr {$clock_x + 1.0}]]
