# Structural check of the full-size design as it would be synthesized
yosys -import

if {![info exists ::env(FLOW_HOME)]} {
  error "FLOW_HOME is not set, so the ASAP7 macro and cell libraries cannot be found"
}
set rtl [expr {[info exists ::env(RTL)] ? $::env(RTL) : "rtl"}]
set platform $::env(FLOW_HOME)/platforms/asap7

# Macros and the clock-gate cell stay black boxes
foreach lib [lsort [glob $platform/lib/NLDM/fakeram*.lib $platform/lib/NLDM/fakeregfile*.lib]] {
  read_liberty -lib $lib
}
read_liberty -lib $platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

read_slang -D SYNTHESIS -GNUM_CHANNELS=48 -GNUM_LANES=512 -F $rtl/ppy_src.f --top ppy_top
hierarchy -check -top ppy_top
proc

# No latch may come out of process lowering
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

flatten
opt_clean
# Combinational loops, undriven and multiply driven nets
check -assert
tee -o $::env(BUILD_DIR)/elab_stat.txt stat
