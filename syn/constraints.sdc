# Popayan-BB timing constraints, for ppy_top and for each unit on its own
#
# Times in ps, loads in fF (the ASAP7 library units).

set core_period 2444.0
set fe_period 24438.0

# Clocks
create_clock -name core_clk -period $core_period [get_ports core_clk]
set has_fe_clk [expr {[llength [get_ports -quiet fe_clk]] > 0}]
if {$has_fe_clk} {
  create_clock -name fe_clk -period $fe_period [get_ports fe_clk]
}

# Clock domain crossings
#
# Every path between the two clocks lies in the sample FIFO of
# ppy_ingress_fifo. The storage flops are written on fe_clk and read on
# core_clk through the read multiplexer into core_sample with no
# synchronizer. A word is read two core clocks after its write pointer
# reaches the first synchronizer flop at the earliest, so the data path must
# settle within about 4.9 ns. The Gray pointer bits must reach their first
# synchronizer flop within one period of the receiving clock of each other,
# or the receiving side can see a pointer that never existed. We bound the
# data path to one core period and each pointer bus to one period of its
# receiving clock. Clock latency is left out of the bounds, because the
# storage, both pointers and their receivers sit on the same two clock trees,
# so the latencies cancel in what the FIFO needs.
#
# Hold is not checked on these paths. The capture edge has no fixed relation
# to the launch edge, the first synchronizer flop is allowed to go
# metastable, and a storage word stays unchanged from before its write
# pointer crosses until after the read pointer has crossed back.
#
# A pattern that matches nothing stops the run, so a renamed flop cannot
# leave a crossing unbounded. The same patterns match ppy_top and a unit run
# of ppy_ingress. sta.tcl reports the bounds from crossing_bounds.
proc cells_or_fail {pattern} {
  set cells [get_cells -quiet -hierarchical $pattern]
  if {[llength $cells] == 0} {
    error "constraints.sdc: no cell matches $pattern"
  }
  return $cells
}

proc pins_or_fail {pattern} {
  set pins [get_pins -quiet -hierarchical $pattern]
  if {[llength $pins] == 0} {
    error "constraints.sdc: no pin matches $pattern"
  }
  return $pins
}

proc bound_crossing {name delay from to} {
  set_max_delay -ignore_clock_latency -from $from -to $to $delay
  set_false_path -hold -from $from -to $to
  lappend ::crossing_bounds [list $name $delay $from $to]
}

set crossing_bounds {}
if {$has_fe_clk} {
  bound_crossing fifo_data $core_period \
    [cells_or_fail {*u_fifo.storage[*}] [pins_or_fail {*u_fifo.core_sample[*/D}]
  bound_crossing write_pointer $core_period \
    [get_clocks fe_clk] [pins_or_fail {*u_fifo.u_write_gray_sync.stage*/D}]
  bound_crossing read_pointer $fe_period \
    [get_clocks core_clk] [pins_or_fail {*u_fifo.u_read_gray_sync.stage*/D}]

  # Each reset synchronizer is cleared asynchronously by the other domain's
  # reset and releases through its own two flops, so its clear is a false
  # path from the other clock.
  set_false_path -from [get_clocks fe_clk] -to [cells_or_fail {*u_fifo.u_fe_reset_core.stage*}]
  set_false_path -from [get_clocks core_clk] -to [cells_or_fail {*u_fifo.u_core_reset_fe.stage*}]
}

# Port budgets
#
# The logic outside a port gets 30% of its clock period: for an input the
# driving register's clock-to-output and the wire to us, for an output the
# wire and the setup of the receiving register. Our own register-to-output
# and input-to-register paths get the other 70%. In a unit run the neighbour
# unit takes the 30%, so a path straight through a unit from input to output
# has 40% of the period.
#
# The minimum input delay of 30 ps is just below the clock-to-output of an
# unloaded ASAP7 register at the fast corner (34 ps) with no logic behind it,
# so hold at the input registers is checked against a real arrival. The
# minimum output delay of -20 ps makes us hold our outputs for 20 ps past the
# edge, for the hold time of the receiving register.
set io_budget 0.30
set input_delay_min 30.0
set output_delay_min -20.0

set fe_inputs [get_ports -quiet {fe_rst_n fe_valid fe_i* fe_q*}]
set core_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[lsearch -exact {core_clk fe_clk fe_rst_n fe_valid} $name] < 0 &&
      ![string match {fe_i*} $name] && ![string match {fe_q*} $name]} {
    lappend core_inputs $name
  }
}

set_input_delay -clock core_clk -max [expr {$io_budget * $core_period}] [get_ports $core_inputs]
set_input_delay -clock core_clk -min $input_delay_min [get_ports $core_inputs]
set_output_delay -clock core_clk -max [expr {$io_budget * $core_period}] [all_outputs]
set_output_delay -clock core_clk -min $output_delay_min [all_outputs]

if {$has_fe_clk} {
  set_input_delay -clock fe_clk -max [expr {$io_budget * $fe_period}] $fe_inputs
  set_input_delay -clock fe_clk -min $input_delay_min $fe_inputs
}

# Port electrical environment, the same drive and load as the synthesis
# mapping assumes. The reset ports are driven ideally, because before layout
# they reach thousands of pins without a buffer tree and a real driver would
# make every data use of the reset look many nanoseconds late. The layout
# flow builds the trees and times them.
set reset_ports [get_ports -quiet {core_rst_n fe_rst_n}]
set data_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[lsearch -exact {core_clk fe_clk core_rst_n fe_rst_n} $name] < 0} {
    lappend data_inputs $name
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports $data_inputs]
set_input_transition 0.0 $reset_ports
set_load 3.9 [all_outputs]
