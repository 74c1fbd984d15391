# Top-level failure cases

Cases where the block disagrees with the specification, found by the top-level tests. Each
names the test that reproduces it (`make tb-<test>`).

## BAD_DESCRIPTOR of a TRK from an ACQ tag names the channel's generation

A TRK with from_acq whose descriptor differs from the one the ACQ used is rejected with
BAD_DESCRIPTOR, as specified, but its acknowledgment carries the channel's current generation
(4 in the case found) where the specification gives 0 for a command that no channel executed.
Reproduced by `make tb-random_s7` and `make tb-random_s3`.

## A live code loop at the rate limit writes code rate words above len × 2^22

`make tb-block_start_epochs_dll` starts a 64-chip code at 16 input samples a chip at the largest
rate that TRK admits, 0x1000_0000 (len × 2^22), with its epochs on sample 0 of every block and a
31.875 Hz DLL, and the signal runs 2 ppm faster than that rate. The Filter update section limits
every new code rate word to Wmax = min(2^31 - 1, len · 2^22), here 0x1000_0000, so a code period
never lasts less than a block. The loops write the words above it, for example 0x1000_0025 in
the UPDATE of the dump at sample 11,264 and 0x1000_0284 at sample 15,361, and the correlator
runs at them. The model in this tree has no limit either and agrees with the block, so the
test's own check of every UPDATE of that channel against the limit reports the fault (28 words
above it).
