# M18: epoch_position of ppy_corr_accum defaults to 7 instead of 0. The value
# only reaches a dump or sync prompt through a group with an epoch, where the
# loop sets it, so we compare the correlator's ports with the net unmatched,
# together with the accumulator nets that decide whether a group has an
# epoch, so every partition that sees the position also sees that decision.

[gold]
read_liberty -lib macros/fakeregfile_128x64.lib
read_liberty -lib macros/fakeregfile_64x64.lib
read_liberty -lib macros/fakeregfile_32x46.lib
read_slang -F gold/common/common.f -F gold/correlator/correlator.f --top ppy_correlator --blackboxed-module ppy_ram_1r1w --blackboxed-module ppy_corr_schedule --blackboxed-module ppy_corr_setup --blackboxed-module ppy_corr_code_nco --blackboxed-module ppy_corr_carrier_nco --blackboxed-module ppy_corr_wipe --blackboxed-module ppy_corr_replica --blackboxed-module ppy_corr_mac
hierarchy -top ppy_correlator
proc
flatten
opt_clean

[gate]
read_liberty -lib macros/fakeregfile_128x64.lib
read_liberty -lib macros/fakeregfile_64x64.lib
read_liberty -lib macros/fakeregfile_32x46.lib
read_slang -F gate/common/common.f -F gate/correlator/correlator.f --top ppy_correlator --blackboxed-module ppy_ram_1r1w --blackboxed-module ppy_corr_schedule --blackboxed-module ppy_corr_setup --blackboxed-module ppy_corr_code_nco --blackboxed-module ppy_corr_carrier_nco --blackboxed-module ppy_corr_wipe --blackboxed-module ppy_corr_replica --blackboxed-module ppy_corr_mac
hierarchy -top ppy_correlator
proc
flatten
opt_clean

[match ppy_correlator]
gold-nomatch *epoch_position
gold-nomatch u_accum.dump_next
gold-nomatch u_accum.has_epoch
gold-nomatch u_accum.swap_here
gold-nomatch u_accum.close
gold-nomatch u_accum.emit_prompt
gold-nomatch *dump_emit
gold-nomatch *swap_applied

[collect *]
join *

[strategy sby]
use sby
depth 5
