ppy_loops_checker.sv
ppy_loops_bind.sv
