# Record path from the arbiter through the record FIFO and the ring writer to the AXI bus.
# The formal target builds a copy of the package with a 2-deep record FIFO and 2-beat bursts
# and points RECORD_PKG at it. The ring has 4 slots unless a task says 2.
# order: bounded check of sequence numbers, drop counts and RING_DONE steps, depth 22. A full
# FIFO first appears at step 6, the write pointer wraps at step 8, the read pointer at step 14
# and RING_DONE at step 20. It stays bounded, because two of its checks compare 32-bit counts
# (bursts against records stored, RING_DONE against responses) that fail once a count wraps
# after 2^32 records, so they are not invariants.
# payload: bounded check of one followed record, beat by beat, depth 15, past the full FIFO and
# both pointer wraps (step 14). The RING_DONE wrap (step 20) is out of its reach, because the
# solver time doubles with every step there. It stays bounded for the same reason as the order
# check: the followed record's check fires again when the 32-bit burst count comes back to its
# sequence number, 2^32 records later, on another record.
# payload_ring2: the payload check with a 2-slot ring, depth 15, where RING_DONE wraps at step
# 14, after the full FIFO (step 6) and the write pointer wrap (step 8). The read pointer wraps at
# step 17 there, so the two payload tasks together reach every wrap.
# reach: covers of a full FIFO, both pointer wraps, a drop, the overflow record, an error
# response and a RING_DONE wrap (step 20), depth 22
# reach_ring2: the same covers with a 2-slot ring (full FIFO and drop at step 6, write pointer
# wrap and overflow record at 8, error at 10, RING_DONE wrap at 14, read pointer wrap at 17),
# depth 18
[tasks]
order
payload
payload_ring2
reach
reach_ring2

[options]
order: mode bmc
order: depth 22
payload: mode bmc
payload: depth 15
payload_ring2: mode bmc
payload_ring2: depth 15
reach: mode cover
reach: depth 22
reach_ring2: mode cover
reach_ring2: depth 18

[engines]
order: smtbmc yices
payload: smtbmc bitwuzla
payload_ring2: smtbmc bitwuzla
reach: smtbmc yices
reach_ring2: smtbmc yices

[script]
order: read_slang -DSYNTHESIS -G CHECK_DATA=0 ppy_pkg.sv ppy_ram_1r1w.sv ppy_host_record_fifo.sv ppy_host_ring_writer.sv ppy_host_records_formal.sv --top ppy_host_records_formal
payload: read_slang -DSYNTHESIS -G CHECK_DATA=1 ppy_pkg.sv ppy_ram_1r1w.sv ppy_host_record_fifo.sv ppy_host_ring_writer.sv ppy_host_records_formal.sv --top ppy_host_records_formal
payload_ring2: read_slang -DSYNTHESIS -G CHECK_DATA=1 -G RING_SIZE_LOG2=1 ppy_pkg.sv ppy_ram_1r1w.sv ppy_host_record_fifo.sv ppy_host_ring_writer.sv ppy_host_records_formal.sv --top ppy_host_records_formal
reach: read_slang -DSYNTHESIS -G CHECK_DATA=1 ppy_pkg.sv ppy_ram_1r1w.sv ppy_host_record_fifo.sv ppy_host_ring_writer.sv ppy_host_records_formal.sv --top ppy_host_records_formal
reach_ring2: read_slang -DSYNTHESIS -G CHECK_DATA=1 -G RING_SIZE_LOG2=1 ppy_pkg.sv ppy_ram_1r1w.sv ppy_host_record_fifo.sv ppy_host_ring_writer.sv ppy_host_records_formal.sv --top ppy_host_records_formal
prep -top ppy_host_records_formal

[files]
ppy_pkg.sv ${RECORD_PKG}
../../rtl/common/ppy_ram_1r1w.sv
../../rtl/host/ppy_host_record_fifo.sv
../../rtl/host/ppy_host_ring_writer.sv
ppy_host_records_formal.sv
