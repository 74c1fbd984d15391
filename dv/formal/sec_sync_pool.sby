# Secondary sync accumulation pool (NUM_CHANNELS = 2) with the pool and start-time RAMs
# replaced by stand-ins with free read data
# ownership: unbounded proof (PDR) of region ownership of the writes, the spare-region holder,
# its release on completion and cancel, and no prompt loss. The engine's reads are left out,
# because neither PDR (20 minutes) nor k-induction with these assertions closes on them.
# reads: unbounded proof (k-induction, length 2) that the engine reads only regions it owns,
# long jobs included. The seven properties of the ownership task are taken as assumptions here,
# which is sound because that task proves them on the same design and environment. The engine's
# channel, base, length and entry are tied to the job table, and every live job to its region.
# reach: covers of a new holder writing after writes left by a cancelled job (step 9), of the
# pool operation FIFO's write pointer (step 11) and read pointer (step 12) back at the first
# slot, and of the engine reading a finished short job (step 28), depth 30
[tasks]
ownership
reads
reach

[options]
ownership: mode prove
reads: mode prove
reads: depth 2
reach: mode cover
reach: depth 30

[engines]
ownership: abc pdr
reads: smtbmc yices
reach: smtbmc yices

[script]
ownership: read_slang -DSYNTHESIS -G NUM_CHANNELS=2 -G CHECK_ENGINE_READ=0 ppy_pkg.sv ppy_ram_stub.sv ppy_sec_sync_code.sv ppy_sec_sync_engine.sv ppy_sec_sync.sv ppy_sec_sync_pool_formal.sv --top ppy_sec_sync_pool_formal
reads: read_slang -DSYNTHESIS -G NUM_CHANNELS=2 -G ASSUME_OWNERSHIP=1 ppy_pkg.sv ppy_ram_stub.sv ppy_sec_sync_code.sv ppy_sec_sync_engine.sv ppy_sec_sync.sv ppy_sec_sync_pool_formal.sv --top ppy_sec_sync_pool_formal
reach: read_slang -DSYNTHESIS -G NUM_CHANNELS=2 ppy_pkg.sv ppy_ram_stub.sv ppy_sec_sync_code.sv ppy_sec_sync_engine.sv ppy_sec_sync.sv ppy_sec_sync_pool_formal.sv --top ppy_sec_sync_pool_formal
prep -top ppy_sec_sync_pool_formal
setundef -undriven -anyseq

[files]
../../rtl/common/ppy_pkg.sv
ppy_ram_stub.sv
../../rtl/sec_sync/ppy_sec_sync_code.sv
../../rtl/sec_sync/ppy_sec_sync_engine.sv
../../rtl/sec_sync/ppy_sec_sync.sv
ppy_sec_sync_pool_formal.sv
