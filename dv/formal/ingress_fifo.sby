# Ingress sample FIFO across fe_clk and core_clk, both clocks free (multiclock)
# pointers: unbounded proof (k-induction) of no overflow, no underflow and the gap mark as written,
# with either reset free to assert again at any time
# progress: unbounded proof (PDR) that the oldest stored sample waits at most 4 core clocks
# samples: unbounded proof (k-induction, length 6) of order, contents and gap marks end to end.
# The followed sample's slot, index and data are harness state, so the proof covers every slot
# reuse and pointer wrap.
# reach: covers of the longest wait (step 15), a gap-marked sample at the output, a full FIFO, the
# ninth write and the ninth sample at the output (step 31), depth 32
[tasks]
pointers
progress
samples
reach

[options]
pointers: mode prove
pointers: depth 8
progress: mode prove
samples: mode prove
samples: depth 6
reach: mode cover
reach: depth 32
multiclock on

[engines]
pointers: smtbmc yices
progress: abc pdr
samples: smtbmc yices
reach: smtbmc yices

[script]
pointers: read_slang -DSYNTHESIS -G CHECK_DATA=0 ppy_pkg.sv ppy_ingress_pkg.sv ppy_sync_cell.sv ppy_reset_sync.sv ppy_ingress_fifo.sv ppy_ingress_fifo_formal.sv --top ppy_ingress_fifo_formal
progress: read_slang -DSYNTHESIS -G CHECK_DATA=0 -G CHECK_PROGRESS=1 ppy_pkg.sv ppy_ingress_pkg.sv ppy_sync_cell.sv ppy_reset_sync.sv ppy_ingress_fifo.sv ppy_ingress_fifo_formal.sv --top ppy_ingress_fifo_formal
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
