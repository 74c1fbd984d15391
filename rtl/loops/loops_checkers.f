ppy_loops_checker.sv
ppy_loops_bind.sv
ppy_loop_fifo_checker.sv
