# Top-level failure cases

Cases where the block disagrees with the specification, found by the top-level tests. Each
names the test that reproduces it (`make tb-<test>`).

## BAD_DESCRIPTOR of a TRK from an ACQ tag names the channel's generation

A TRK with from_acq whose descriptor differs from the one the ACQ used is rejected with
BAD_DESCRIPTOR, as specified, but its acknowledgment carries the channel's current generation
(4 in the case found) where the specification gives 0 for a command that no channel executed.
Reproduced by `make tb-random_s7` and `make tb-random_s3`.
