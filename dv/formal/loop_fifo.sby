# Loops output FIFO: entries leave once and in order, level and valid exact
# depth4 is the size the loops unit builds, depth3 checks the pointer wrap of a depth that is
# not a power of two. Entries are 8 bits wide because every bit is stored alike.
[tasks]
depth4
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -DSYNTHESIS -G DEPTH=4 ppy_loop_fifo.sv ppy_loop_fifo_formal.sv --top ppy_loop_fifo_formal
depth3: read_slang -DSYNTHESIS -G DEPTH=3 ppy_loop_fifo.sv ppy_loop_fifo_formal.sv --top ppy_loop_fifo_formal
prep -top ppy_loop_fifo_formal

[files]
../../rtl/loops/ppy_loop_fifo.sv
ppy_loop_fifo_formal.sv
