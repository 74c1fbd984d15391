// Core clock, core reset and interrupt
interface ppy_tb_core_if (
    input logic clk
);
  logic rst_n;
  logic irq;
endinterface
