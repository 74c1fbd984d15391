# Top-level failure cases

Cases where the block disagrees with the specification, found by the top-level tests. Each
names the test that reproduces it (`make tb-<test>`).

## BAD_DESCRIPTOR of a TRK from an ACQ tag names the channel's generation

A TRK with from_acq whose descriptor differs from the one the ACQ used is rejected with
BAD_DESCRIPTOR, as specified, but its acknowledgment carries the channel's current generation
(4 in the case found) where the specification gives 0 for a command that no channel executed.
Reproduced by `make tb-random_s7` and `make tb-random_s3`.

## An epoch on sample 1,023 of a block that starts more than 511 chips before the code end

At a code rate word of 0x7FFF_FFFF a block moves the code by just under 511.5 chips from its
first to its last sample, so a block that starts 511.25 chips before the end of a 1,023-chip code
holds an epoch on sample 1,023. The correlator's checker fires `a_scout_first_epoch` at that
epoch, and a RECFG taken for that block swaps one period later (sample time 9,213 where the
epoch is 7,167). Reproduced by `make tb-epoch_last_sample`, `make tb-epoch_last_sample_full`,
`make tb-epoch_last_sample_random` and `make tb-epoch_last_sample_random_full`.
