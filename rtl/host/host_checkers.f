ppy_host_checker.sv
ppy_host_bind.sv
ppy_host_cmd_queue_checker.sv
ppy_host_regs_checker.sv
