# Secondary sync accumulation pool (NUM_CHANNELS = 2) with the pool and start-time RAMs
# replaced by stand-ins with free read data
# reach: covers of a new holder writing after writes left by a cancelled job (step 9), of the
# pool operation FIFO's write pointer (step 11) and read pointer (step 12) back at the first
# slot, and of the engine reading a finished short job (step 28), depth 30
# ownership: bounded check of region ownership and the spare-region holder, depth 30, past every
# cover. The operation FIFO was not seen full within the depth, because prompts come at least
# three clocks apart. Neither k-induction with the present assertions nor abc pdr (20 minutes)
# closes the proof.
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
