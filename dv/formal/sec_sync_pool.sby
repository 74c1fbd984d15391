# Secondary sync accumulation pool (NUM_CHANNELS = 2) with the pool and start-time RAMs
# replaced by stand-ins with free read data
# reach: covers of a new holder writing after writes left by a cancelled job, and of the engine
# reading a finished short job (step 28), depth 30
# ownership: bounded check of region ownership and the spare-region holder, depth 30, past both
# covers
[tasks]
ownership
reach

[options]
ownership: mode bmc
ownership: depth 30
reach: mode cover
reach: depth 30

[engines]
ownership: smtbmc yices
reach: smtbmc yices

[script]
read_slang -DSYNTHESIS -G NUM_CHANNELS=2 ppy_pkg.sv ppy_ram_stub.sv ppy_sec_sync_code.sv ppy_sec_sync_engine.sv ppy_sec_sync.sv ppy_sec_sync_pool_formal.sv --top ppy_sec_sync_pool_formal
prep -top ppy_sec_sync_pool_formal
setundef -undriven -anyseq

[files]
../../rtl/common/ppy_pkg.sv
ppy_ram_stub.sv
../../rtl/sec_sync/ppy_sec_sync_code.sv
../../rtl/sec_sync/ppy_sec_sync_engine.sv
../../rtl/sec_sync/ppy_sec_sync.sv
ppy_sec_sync_pool_formal.sv
