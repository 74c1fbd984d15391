`verilator_config
// Line and branch coverage of the RTL only. The testbench, the model and the
// simulator's own std package stay uninstrumented, which keeps their per-clock
// code lean. Covergroups are not affected, so the test plan's cover points remain.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/model/*"
coverage_off -file "*verilated_std.sv"
