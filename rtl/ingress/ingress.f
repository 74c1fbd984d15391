ppy_ingress_pkg.sv
ppy_ingress_fifo.sv
ppy_ingress_blocks.sv
ppy_snapshot_writer.sv
ppy_ingress.sv
