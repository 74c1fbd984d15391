# Host register file: a CMD_PUSH that finds the queue full pushes nothing and answers SLVERR
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS ppy_pkg.sv ppy_host_regs.sv ppy_host_regs_formal.sv --top ppy_host_regs_formal
prep -top ppy_host_regs_formal

[files]
../../rtl/common/ppy_pkg.sv
../../rtl/host/ppy_host_regs.sv
ppy_host_regs_formal.sv
