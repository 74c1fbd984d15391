# Record path from the arbiter through the record FIFO and the ring writer to the AXI bus.
# The formal target builds a copy of the package with a 2-deep record FIFO and 2-beat bursts
# and points RECORD_PKG at it.
# order: bounded check of sequence numbers, drop counts and RING_DONE steps, depth 22. A full
# FIFO first appears at step 6, the write pointer wraps at step 8, the read pointer at step 14
# and RING_DONE at step 20.
# payload: bounded check of one followed record, beat by beat, depth 15, past the full FIFO and
# both pointer wraps. The RING_DONE wrap (step 20) is out of its reach, because the solver time
# doubles with every step there. The beats do not depend on the ring slot, and the RING_DONE steps
# are checked by the order check.
# reach: covers of a full FIFO, both pointer wraps, a drop, the overflow record, an error
# response and a RING_DONE wrap (step 20), depth 22
[tasks]
order
payload
reach

[options]
order: mode bmc
order: depth 22
payload: mode bmc
payload: depth 15
reach: mode cover
reach: depth 22

[engines]
order: smtbmc yices
payload: smtbmc bitwuzla
reach: smtbmc yices

[script]
order: read_slang -DSYNTHESIS -G CHECK_DATA=0 ppy_pkg.sv ppy_ram_1r1w.sv ppy_host_record_fifo.sv ppy_host_ring_writer.sv ppy_host_records_formal.sv --top ppy_host_records_formal
payload: read_slang -DSYNTHESIS -G CHECK_DATA=1 ppy_pkg.sv ppy_ram_1r1w.sv ppy_host_record_fifo.sv ppy_host_ring_writer.sv ppy_host_records_formal.sv --top ppy_host_records_formal
reach: read_slang -DSYNTHESIS -G CHECK_DATA=1 ppy_pkg.sv ppy_ram_1r1w.sv ppy_host_record_fifo.sv ppy_host_ring_writer.sv ppy_host_records_formal.sv --top ppy_host_records_formal
prep -top ppy_host_records_formal

[files]
ppy_pkg.sv ${RECORD_PKG}
../../rtl/common/ppy_ram_1r1w.sv
../../rtl/host/ppy_host_record_fifo.sv
../../rtl/host/ppy_host_ring_writer.sv
ppy_host_records_formal.sv
