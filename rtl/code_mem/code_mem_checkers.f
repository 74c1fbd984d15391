ppy_code_streamer_checker.sv
ppy_code_mem_checker.sv
