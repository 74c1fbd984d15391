# M17: tree_group of ppy_correlator resets to 255 instead of 0. It follows
# sign_group from the first clock after reset, and accum_group takes the odd
# value only while accum_valid is low, so nothing reaches a port. We leave
# the group and valid stages between them unmatched, together with the
# accumulator nets that depend on them, so every partition that sees the
# group index also sees whether it is valid.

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
gold-nomatch tree_group
gold-nomatch accum_group
gold-nomatch tree_valid
gold-nomatch accum_valid
gold-nomatch u_accum.group_index
gold-nomatch u_accum.group_valid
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
