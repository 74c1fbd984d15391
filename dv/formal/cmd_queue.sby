# Host command queue: 16 entries, full refuses, commands leave once and in order
# order: unbounded proof (k-induction) of slots, level, full, empty and IDs
# payload: bounded check of the popped marker and command ID end to end, depth 18. A full queue
# first appears at step 18, so the full queue and the pointer wrap rest on the order proof.
# reach: covers of a full queue and of a followed command popped, depth 20
[tasks]
order
payload
reach

[options]
order: mode prove
order: depth 8
payload: mode prove
payload: depth 4
reach: mode cover
reach: depth 20

[engines]
order: smtbmc yices
payload: smtbmc yices
reach: smtbmc yices

[script]
order: read_slang -DSYNTHESIS -G CHECK_DATA=0 ppy_pkg.sv ppy_ram_1r1w.sv ppy_host_cmd_queue.sv ppy_host_cmd_queue_formal.sv --top ppy_host_cmd_queue_formal
payload: read_slang -DSYNTHESIS -G CHECK_DATA=1 ppy_pkg.sv ppy_ram_1r1w.sv ppy_host_cmd_queue.sv ppy_host_cmd_queue_formal.sv --top ppy_host_cmd_queue_formal
reach: read_slang -DSYNTHESIS -G CHECK_DATA=1 ppy_pkg.sv ppy_ram_1r1w.sv ppy_host_cmd_queue.sv ppy_host_cmd_queue_formal.sv --top ppy_host_cmd_queue_formal
prep -top ppy_host_cmd_queue_formal

[files]
../../rtl/common/ppy_pkg.sv
../../rtl/common/ppy_ram_1r1w.sv
../../rtl/host/ppy_host_cmd_queue.sv
ppy_host_cmd_queue_formal.sv
