ppy_loops_pkg.sv
ppy_loop_gain_table.sv
ppy_loop_cordic.sv
ppy_loop_engine.sv
ppy_loop_fifo.sv
ppy_loops.sv
