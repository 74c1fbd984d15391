# Correlation engine of the secondary sync against a copy with one line changed
# (gold/ and gate/ are filled by sec_sync_pair.sh). M19 turns the second-peak
# test into >=, and a magnitude equal to the second peak then writes the value
# it already holds. We use the sby strategy because the sat strategy of this
# eqy reports registered changes as equivalent (a register taking d against
# one taking !d passes).
[gold]
read_slang gold/ppy_pkg.sv gold/ppy_sec_sync_engine.sv --top ppy_sec_sync_engine
prep -top ppy_sec_sync_engine
memory_map
opt_clean

[gate]
read_slang gate/ppy_pkg.sv gate/ppy_sec_sync_engine.sv --top ppy_sec_sync_engine
prep -top ppy_sec_sync_engine
memory_map
opt_clean

[strategy sby]
use sby
depth 5
