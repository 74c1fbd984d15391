ppy_host_regs.sv
ppy_host_cmd_queue.sv
ppy_host_dispatch.sv
ppy_host_ack.sv
ppy_host_record_fifo.sv
ppy_host_ring_writer.sv
ppy_host.sv
