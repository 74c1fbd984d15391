# Loops dump FIFO (NUM_CHANNELS = 4) with the loop engine replaced by a free-delay stand-in
# order: unbounded proof (k-induction) of slots, level and ready
# payload: bounded check of the dump read after every pop, with a marker payload, depth 16
# reach: cover of a followed dump read (first at step 4), depth 14
# SYNTHESIS is undefined (read_slang defines it), so the RAM wrappers are
# their flop models rather than macro tiles that the proof has no model of.
[tasks]
order
payload
reach

[options]
order: mode prove
order: depth 8
payload: mode bmc
payload: depth 16
reach: mode cover
reach: depth 14

[engines]
smtbmc yices

[script]
order: read_slang -U SYNTHESIS -G CHECK_DATA=0 ppy_pkg.sv ppy_loops_pkg.sv ppy_ram_1r1w.sv ppy_ram_1p.sv ppy_loop_fifo.sv ppy_loop_engine_stub.sv ppy_loops.sv ppy_loops_dump_formal.sv --top ppy_loops_dump_formal
payload: read_slang -U SYNTHESIS -G CHECK_DATA=1 ppy_pkg.sv ppy_loops_pkg.sv ppy_ram_1r1w.sv ppy_ram_1p.sv ppy_loop_fifo.sv ppy_loop_engine_stub.sv ppy_loops.sv ppy_loops_dump_formal.sv --top ppy_loops_dump_formal
reach: read_slang -U SYNTHESIS -G CHECK_DATA=1 ppy_pkg.sv ppy_loops_pkg.sv ppy_ram_1r1w.sv ppy_ram_1p.sv ppy_loop_fifo.sv ppy_loop_engine_stub.sv ppy_loops.sv ppy_loops_dump_formal.sv --top ppy_loops_dump_formal
prep -top ppy_loops_dump_formal
setundef -undriven -anyseq

[files]
../../rtl/common/ppy_pkg.sv
../../rtl/loops/ppy_loops_pkg.sv
../../rtl/common/ppy_ram_1r1w.sv
../../rtl/common/ppy_ram_1p.sv
../../rtl/loops/ppy_loop_fifo.sv
ppy_loop_engine_stub.sv
../../rtl/loops/ppy_loops.sv
ppy_loops_dump_formal.sv
