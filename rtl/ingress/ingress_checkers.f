ppy_ingress_fifo_checker.sv
ppy_ingress_checker.sv
