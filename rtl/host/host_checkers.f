ppy_host_checker.sv
ppy_host_bind.sv
