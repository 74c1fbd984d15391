ppy_pkg.sv
ppy_ram_1p.sv
ppy_ram_1r1w.sv
ppy_sync_cell.sv
ppy_reset_sync.sv
ppy_clock_gate.sv
