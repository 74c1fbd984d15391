dv/tb/ppy_tb_fe_if.sv
dv/tb/ppy_tb_core_if.sv
dv/tb/ppy_tb_axil_if.sv
dv/tb/ppy_tb_axi_if.sv
dv/tb/ppy_tb_port_checker.sv
dv/tb/ppy_tb_pkg.sv
dv/tb/ppy_tb_top.sv
