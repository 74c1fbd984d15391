# Top-level failure cases

Cases where the block disagrees with the specification, found by the top-level tests. Each
names the test that reproduces it (`make tb-<test>`).

## Back-to-back LATCH commands produce no LATCH records

Test: `ring_full` (seed 113, 8 channels, 64 lanes).

Stimulus: channels 0 to 3 track L5 signals. With the record reader paused, 40 LATCH commands
are pushed back to back (ARG0 = 0xFFFFFFFF, ARG1 = 0, no AXI4-Lite delays). Every push gets
OKAY and every command is acknowledged with status OK.

Expected: each LATCH writes one LATCH record for each of the four running channels, 160 in all.
The ring (16 records) and the record FIFO (64) then fill, so records are dropped and counted in
`DROP_COUNT`, and `IRQ_STATUS.RECORD_DROP` is set.

Seen: no LATCH record at all, including for the first LATCH. The channel manager's own checker
reports `command_while_outstanding` ("command accepted before the previous one was
acknowledged") 22 times during the burst. `DROP_COUNT` stays 0, and at the end the model lists
the 160 LATCH records as expected and never read. A single LATCH in `latch_all` and `l1c_tmboc`
works.

Specification, Latch: "It captures, for every running channel in the mask, the state at the
first sample of the next block whose processing has not started when the command is accepted."
Commands: "Every command produces exactly one acknowledgment record. A rejected
command changes no state."
