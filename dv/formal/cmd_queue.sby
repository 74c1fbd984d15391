# Host command queue: 16 entries, full refuses, commands leave once and in order
# order: unbounded proof (k-induction) of slots, level, full, empty and IDs
# payload: unbounded proof (k-induction, length 2) of the popped marker and command ID end to
# end at 16 entries. The followed command's slot, ID and marker and the ID of every held slot,
# given by its slot number and the next pop's ID, are harness state, so the proof covers every
# full queue and pointer wrap. The queue entries are mapped to flops for bitwuzla, which closes
# the step in seconds where yices on the memory ran for minutes. payload_small does the same.
# payload_small: unbounded proof (k-induction, length 2) of the same checks on a copy of the
# package with a 4-entry queue, with the held slots' IDs chained slot to slot
# reach: covers of a full queue and of a followed command popped, depth 20
# reach_small: at 4 entries, covers of a full queue and of the write pointer wrap (both step 6)
# and of a followed command leaving through the wrapped read pointer (step 8), depth 12
[tasks]
order
payload
payload_small
reach
reach_small

[options]
order: mode prove
order: depth 8
payload: mode prove
payload: depth 2
payload_small: mode prove
payload_small: depth 2
reach: mode cover
reach: depth 20
reach_small: mode cover
reach_small: depth 12

[engines]
payload: smtbmc bitwuzla
order: smtbmc yices
payload_small: smtbmc bitwuzla
reach: smtbmc yices
reach_small: smtbmc yices

[script]
order: read_slang -DSYNTHESIS -G CHECK_DATA=0 ppy_pkg.sv ppy_ram_1r1w.sv ppy_host_cmd_queue.sv ppy_host_cmd_queue_formal.sv --top ppy_host_cmd_queue_formal
payload: read_slang -DSYNTHESIS -G CHECK_DATA=1 -G CHECK_HELD_IDS=1 ppy_pkg.sv ppy_ram_1r1w.sv ppy_host_cmd_queue.sv ppy_host_cmd_queue_formal.sv --top ppy_host_cmd_queue_formal
payload_small: read_slang -DSYNTHESIS -G CHECK_DATA=1 -G CHECK_SLOTS=1 cmd_pkg.sv ppy_ram_1r1w.sv ppy_host_cmd_queue.sv ppy_host_cmd_queue_formal.sv --top ppy_host_cmd_queue_formal
reach: read_slang -DSYNTHESIS -G CHECK_DATA=1 ppy_pkg.sv ppy_ram_1r1w.sv ppy_host_cmd_queue.sv ppy_host_cmd_queue_formal.sv --top ppy_host_cmd_queue_formal
reach_small: read_slang -DSYNTHESIS -G CHECK_DATA=1 -G COVER_WRAP=1 cmd_pkg.sv ppy_ram_1r1w.sv ppy_host_cmd_queue.sv ppy_host_cmd_queue_formal.sv --top ppy_host_cmd_queue_formal
prep -top ppy_host_cmd_queue_formal
payload: memory_map
payload_small: memory_map

[files]
../../rtl/common/ppy_pkg.sv
cmd_pkg.sv ${CMD_PKG}
../../rtl/common/ppy_ram_1r1w.sv
../../rtl/host/ppy_host_cmd_queue.sv
ppy_host_cmd_queue_formal.sv
