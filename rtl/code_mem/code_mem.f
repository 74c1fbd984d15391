ppy_code_arbiter.sv
ppy_code_streamer.sv
ppy_code_replica.sv
ppy_code_mem.sv
