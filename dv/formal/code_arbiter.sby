# Code table arbiter: one grant at most, fixed priority, correlator served at once
[tasks]
three_clients
four_clients

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
three_clients: read_slang -DSYNTHESIS -G NUM_CLIENTS=3 ppy_code_arbiter.sv ppy_code_arbiter_formal.sv --top ppy_code_arbiter_formal
four_clients: read_slang -DSYNTHESIS -G NUM_CLIENTS=4 ppy_code_arbiter.sv ppy_code_arbiter_formal.sv --top ppy_code_arbiter_formal
prep -top ppy_code_arbiter_formal

[files]
../../rtl/code_mem/ppy_code_arbiter.sv
ppy_code_arbiter_formal.sv
