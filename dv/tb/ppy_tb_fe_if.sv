// Front-end sample port as driven by the testbench
interface ppy_tb_fe_if (
    input logic clk
);
  logic       rst_n;
  logic       valid;
  logic [3:0] i;
  logic [3:0] q;
endinterface
