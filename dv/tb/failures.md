# Top-level failure cases

Cases where the block disagrees with the specification, found by the top-level tests. Each
names the test that reproduces it (`make tb-<test>`). There is no open case.
