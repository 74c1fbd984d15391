# Structural check of the full-size design as it would be synthesized

if {![info exists ::env(FLOW_HOME)]} {
  error "FLOW_HOME is not set, so the ASAP7 macro and cell libraries cannot be found"
}
set rtl [expr {[info exists ::env(RTL)] ? $::env(RTL) : "rtl"}]
set platform $::env(FLOW_HOME)/platforms/asap7

# Macros and the clock-gate cell stay black boxes
foreach lib [lsort [glob $platform/lib/NLDM/fakeram*.lib $platform/lib/NLDM/fakeregfile*.lib]] {
  yosys read_liberty -lib $lib
}
yosys read_liberty -lib $platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

yosys read_slang -D SYNTHESIS -GNUM_CHANNELS=48 -GNUM_LANES=512 -F $rtl/ppy_src.f --top ppy_top
yosys hierarchy -check -top ppy_top
yosys proc

# No latch may come out of process lowering
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

yosys flatten
yosys opt_clean
# Combinational loops, undriven and multiply driven nets
yosys check -assert
yosys tee -o $::env(BUILD_DIR)/elab_stat.txt stat
