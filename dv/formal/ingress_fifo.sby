# Ingress sample FIFO across fe_clk and core_clk, both clocks free (multiclock)
# pointers: unbounded proof (k-induction) of no overflow, no underflow and the gap mark as written,
# with either reset free to assert again at any time
# samples: bounded check of order, contents and gap marks end to end, depth 18. A marked sample
# first reaches the output at step 17 and a full FIFO first appears at step 20, so the full FIFO
# rests on the pointers proof.
# reach: covers of a full FIFO and of a gap-marked sample at the output, depth 30
[tasks]
pointers
samples
reach

[options]
pointers: mode prove
pointers: depth 8
samples: mode bmc
samples: depth 18
reach: mode cover
reach: depth 30
multiclock on

[engines]
smtbmc yices

[script]
pointers: read_slang -DSYNTHESIS -G CHECK_DATA=0 ppy_pkg.sv ppy_ingress_pkg.sv ppy_sync_cell.sv ppy_reset_sync.sv ppy_ingress_fifo.sv ppy_ingress_fifo_formal.sv --top ppy_ingress_fifo_formal
samples: read_slang -DSYNTHESIS -G CHECK_DATA=1 ppy_pkg.sv ppy_ingress_pkg.sv ppy_sync_cell.sv ppy_reset_sync.sv ppy_ingress_fifo.sv ppy_ingress_fifo_formal.sv --top ppy_ingress_fifo_formal
reach: read_slang -DSYNTHESIS -G CHECK_DATA=1 ppy_pkg.sv ppy_ingress_pkg.sv ppy_sync_cell.sv ppy_reset_sync.sv ppy_ingress_fifo.sv ppy_ingress_fifo_formal.sv --top ppy_ingress_fifo_formal
prep -top ppy_ingress_fifo_formal

[files]
../../rtl/common/ppy_pkg.sv
../../rtl/ingress/ppy_ingress_pkg.sv
../../rtl/common/ppy_sync_cell.sv
../../rtl/common/ppy_reset_sync.sv
../../rtl/ingress/ppy_ingress_fifo.sv
ppy_ingress_fifo_formal.sv
