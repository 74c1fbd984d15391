// CMD_PUSH refusal checks, bound into ppy_host_regs
// verilator lint_off SYNCASYNCNET
// The properties sample the asynchronous reset in disable iff, which is intended.
module ppy_host_regs_checker (
    input logic       core_clk,
    input logic       core_rst_n,
    input logic       queue_overflow,
    input logic       regs_queue_push,
    input logic       queue_regs_full,
    input logic       s_axil_bvalid,
    input logic [1:0] s_axil_bresp,
    input logic       status_queue_overflow_q
);

  a_refused_push_slverr :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      queue_overflow |=> s_axil_bvalid && s_axil_bresp == 2'b10 && status_queue_overflow_q)
  else $error("CMD_PUSH to a full queue not answered with SLVERR and the overflow bit");

  a_no_push_when_full :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      !(regs_queue_push && queue_regs_full))
  else $error("command pushed into a full queue");

endmodule

bind ppy_host_regs ppy_host_regs_checker u_regs_checker (.*);

// verilator lint_on SYNCASYNCNET
