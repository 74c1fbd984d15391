// Acknowledgment record former
//
// Turns acknowledgments from the channel manager and from the dispatcher into
// ACK records. The two inputs are served alternately when both wait, and the
// manager input never depends on the dispatcher, so a dispatcher held on the
// manager's command port cannot block the manager's acknowledgments.
module ppy_host_ack
  import ppy_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    input sample_time_t ingress_host_sample_time,

    input  logic mgr_host_ack_valid,
    output logic host_mgr_ack_ready,
    input  ack_t mgr_host_ack,

    input  logic dispatch_ack_valid,
    output logic ack_dispatch_ready,
    input  ack_t dispatch_ack,

    output logic    ack_fifo_record_valid,
    input  logic    fifo_ack_record_ready,
    output record_t ack_fifo_record,

    output logic ack_regs_rejected
);

  logic    alive_q;
  logic    record_valid_q;
  record_t record_q;
  logic    last_was_mgr_q;
  logic    load;
  logic    take_mgr;
  logic    take_dispatch;
  ack_t    chosen;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  assign load = alive_q && (!record_valid_q || fifo_ack_record_ready);
  assign take_mgr = load && mgr_host_ack_valid && !(dispatch_ack_valid && last_was_mgr_q);
  assign take_dispatch = load && dispatch_ack_valid && !take_mgr;
  assign host_mgr_ack_ready = take_mgr;
  assign ack_dispatch_ready = take_dispatch;
  assign chosen = take_mgr ? mgr_host_ack : dispatch_ack;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      record_valid_q <= 1'b0;
      record_q <= '0;
      last_was_mgr_q <= 1'b0;
      ack_regs_rejected <= 1'b0;
    end else begin
      ack_regs_rejected <= 1'b0;
      if (take_mgr || take_dispatch) begin
        record_valid_q <= 1'b1;
        last_was_mgr_q <= take_mgr;
        record_q <= '0;
        record_q.rtype <= REC_ACK;
        record_q.channel <= 8'(chosen.channel);
        record_q.generation <= chosen.generation;
        record_q.sample_time <= ingress_host_sample_time;
        record_q.payload[15:0] <= chosen.cmd_id;
        record_q.payload[23:16] <= chosen.opcode;
        record_q.payload[31:24] <= chosen.status;
        record_q.payload[47:32] <= chosen.detail;
        record_q.payload[64+:BLOCK_INDEX_W] <= chosen.start_block;
        ack_regs_rejected <= chosen.status != ACK_OK && chosen.status != ACK_OK_REPLACED;
      end else if (fifo_ack_record_ready) begin
        record_valid_q <= 1'b0;
      end
    end
  end

  assign ack_fifo_record_valid = record_valid_q;
  assign ack_fifo_record = record_q;

endmodule
