# M16: scout_count of ppy_corr_setup starts each scout at 1023 instead of 0.
# The scout shifts ten bits into the ten-bit count at slot times 4 to 13, and
# the count is only read at slot time 14, so the start value never survives.
# The schedule's slot counter is amended into the partitions that use it, so
# a proof sees the slot time advance one step a clock as it does. Partitions
# that hold the scout need more than a short induction and go to PDR.

[gold]
read_liberty -lib macros/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
read_liberty -lib macros/fakeregfile_128x64.lib
read_liberty -lib macros/fakeregfile_64x64.lib
read_liberty -lib macros/fakeregfile_32x46.lib
read_slang -F gold/common/common.f -F gold/correlator/correlator.f --top ppy_correlator --blackboxed-module ppy_ram_1r1w --blackboxed-module ppy_corr_code_nco --blackboxed-module ppy_corr_carrier_nco --blackboxed-module ppy_corr_wipe --blackboxed-module ppy_corr_replica --blackboxed-module ppy_corr_mac --blackboxed-module ppy_corr_accum
hierarchy -top ppy_correlator
proc
flatten
opt_clean

[gate]
read_liberty -lib macros/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
read_liberty -lib macros/fakeregfile_128x64.lib
read_liberty -lib macros/fakeregfile_64x64.lib
read_liberty -lib macros/fakeregfile_32x46.lib
read_slang -F gate/common/common.f -F gate/correlator/correlator.f --top ppy_correlator --blackboxed-module ppy_ram_1r1w --blackboxed-module ppy_corr_code_nco --blackboxed-module ppy_corr_carrier_nco --blackboxed-module ppy_corr_wipe --blackboxed-module ppy_corr_replica --blackboxed-module ppy_corr_mac --blackboxed-module ppy_corr_accum
hierarchy -top ppy_correlator
proc
flatten
opt_clean

[match ppy_correlator]
gold-nomatch u_setup.scout_count
gold-nomatch u_setup.first_epoch_valid
gold-nomatch u_setup.first_epoch_sample
gold-nomatch u_setup.swap_now
gold-nomatch u_setup.slot_in_scout
gold-nomatch u_setup.slot_at_scout_init
gold-nomatch u_setup.slot_at_decide

[partition ppy_correlator]
amend *slot_time
amend *slot_valid

[collect ppy_correlator]
nojoin u_setup.setup
join *

[strategy quick]
use sby
depth 5
noapply ppy_correlator.u_setup.setup

[strategy pdr]
use sby
engine abc pdr
