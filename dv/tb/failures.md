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

## Back-to-back TRK and RECFG pushes trip the channel manager's command checker

Tests: `queue_overflow` (seed 125, 8 channels, 64 lanes) and `load_recfg_full` (seed 121,
48 channels, 512 lanes).

Stimulus in `queue_overflow`: eight TRKs with explicit parameters (channels 0 to 7, descriptor 3,
1,023-chip code) and then RECFGs to the same channels in turn (d1 2, d2 5, tcoh 1), pushed with no
AXI4-Lite delays and only the changed argument words written between pushes. Pushes 1 to 19 get
OKAY and push 20 gets `SLVERR`. In `load_recfg_full` one RECFG per channel is pushed for all
48 channels with at most eight commands unacknowledged, and no push is refused.

Expected: every accepted command is dispatched in order and acknowledged once, and no assertion
of the block fails.

Seen: the records are right. Every ACK has the status the model allows, the model finds every
DUMP, UPDATE and SWAP bit-exact, and in `load_recfg_full` all 48 swaps fall in one block. But the
channel manager's own checker reports `command_while_outstanding` ("command accepted before the
previous one was acknowledged") 19 times in `queue_overflow`, once for nearly every command after
the first while the queue is full, and 33 times during the RECFG burst of `load_recfg_full`. Both
tests fail on these assertions alone. This looks like the same handshake fault that loses the
LATCH records in the case above, reached here with TRK and RECFG.

Specification, Commands: "The push copies the opcode and all six argument words into a
16-entry queue in one step" and "The dispatcher takes commands from the queue in order, checks them
and sends them to the channel manager or the search." Nothing limits how quickly firmware may push.
