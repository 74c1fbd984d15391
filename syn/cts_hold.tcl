# Hold repair after clock-tree synthesis
#
# The flow repairs setup and hold in one pass after clock-tree synthesis.
# While the output ports still miss setup, that pass leaves the input ports'
# hold paths about a clock-tree latency short, and a pass for hold alone
# then repairs every one of them, so we run it here and legalize the buffers.
repair_timing -hold -verbose
detailed_placement
check_placement -verbose
