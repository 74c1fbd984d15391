# Miter of ppy_sec_sync (8 channels, the layout size) against a copy with one
# line changed, for a proof from reset. The pool and start-time RAMs are cut
# out of both copies. Their read data become shared free inputs and their
# address, enable and write data become compared outputs, so equal outputs for
# every read sequence mean equal RAM contents and equal behaviour. Registers
# start at zero in both copies.
# M21 resets job_long_q to 1. The flag is read only for a channel whose job is
# not idle, and every job start writes it, so the outputs should never differ.
# eqy cannot show this because its partitions start from arbitrary states.
read_slang --no-synthesis-define -G NUM_CHANNELS=8 --blackboxed-module ppy_ram_1p --blackboxed-module ppy_ram_1r1w gold/ppy_pkg.sv gold/ppy_ram_1p.sv gold/ppy_ram_1r1w.sv gold/ppy_sec_sync_code.sv gold/ppy_sec_sync_engine.sv gold/ppy_sec_sync.sv --top ppy_sec_sync
hierarchy -top ppy_sec_sync
proc
opt_clean
expose -evert ppy_sec_sync/u_pool ppy_sec_sync/u_start_time
memory -nomap
memory_map
opt_clean
rename ppy_sec_sync gold
design -stash gold

read_slang --no-synthesis-define -G NUM_CHANNELS=8 --blackboxed-module ppy_ram_1p --blackboxed-module ppy_ram_1r1w gate/ppy_pkg.sv gate/ppy_ram_1p.sv gate/ppy_ram_1r1w.sv gate/ppy_sec_sync_code.sv gate/ppy_sec_sync_engine.sv gate/ppy_sec_sync.sv --top ppy_sec_sync
hierarchy -top ppy_sec_sync
proc
opt_clean
expose -evert ppy_sec_sync/u_pool ppy_sec_sync/u_start_time
memory -nomap
memory_map
opt_clean
rename ppy_sec_sync gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
setundef -zero -init
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
opt_clean
write_rtlil miter.il
