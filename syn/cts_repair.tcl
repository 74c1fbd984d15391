# Timing repair after clock-tree synthesis
#
# The flow's own pass is skipped and run here in two steps, setup first and
# then hold. Hold may use the library's hold buffers (HB1xp67 to HB4xp67),
# which the platform keeps out of synthesis and placement. A unit laid out on
# its own sees its inputs arrive 30 ps after the clock edge at the pin while
# its registers are clocked one tree latency later, so every input path needs
# about that latency of delay. An HB4xp67 gives about three times the delay
# of a BUFx2, and with BUFx2 alone the flow's buffer limit was reached before
# hold was met in four units.
repair_timing_helper -setup
set hold_cells [get_lib_cells */HB*xp67_ASAP7_75t_*]
unset_dont_use $hold_cells
repair_timing_helper -hold
set_dont_use $hold_cells
detailed_placement
check_placement -verbose
