// Acknowledgment record former
//
// Turns acknowledgments from the channel manager, the search and the
// dispatcher into ACK records. Waiting inputs are served round robin, and no
// input waits on another, so a dispatcher held on a destination's command
// port cannot block that destination's acknowledgments.
module ppy_host_ack
  import ppy_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    input sample_time_t ingress_host_sample_time,

    input  logic mgr_host_ack_valid,
    output logic host_mgr_ack_ready,
    input  ack_t mgr_host_ack,

    input  logic search_host_ack_valid,
    output logic host_search_ack_ready,
    input  ack_t search_host_ack,

    input  logic dispatch_ack_valid,
    output logic ack_dispatch_ready,
    input  ack_t dispatch_ack,

    output logic    ack_fifo_record_valid,
    input  logic    fifo_ack_record_ready,
    output record_t ack_fifo_record,

    output logic ack_regs_rejected
);

  localparam int INPUT_MGR = 0;
  localparam int INPUT_SEARCH = 1;
  localparam int INPUT_DISPATCH = 2;
  localparam int NUM_INPUTS = 3;

  logic                     alive_q;
  logic                     record_valid_q;
  record_t                  record_q;
  logic    [           1:0] last_grant_q;
  logic                     load;
  logic    [NUM_INPUTS-1:0] waiting;
  logic    [NUM_INPUTS-1:0] take;
  logic    [           1:0] grant_index;
  logic                     grant_found;
  ack_t                     chosen;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  // A new acknowledgment is taken only into an empty record register, so the
  // inputs' ready never depends on the record arbiter. Acknowledgments are a
  // few per command, and one every second clock is enough.
  assign load = alive_q && !record_valid_q;
  assign waiting[INPUT_MGR] = mgr_host_ack_valid;
  assign waiting[INPUT_SEARCH] = search_host_ack_valid;
  assign waiting[INPUT_DISPATCH] = dispatch_ack_valid;

  // Round robin, starting after the last input served
  always_comb begin
    grant_index = last_grant_q;
    grant_found = 1'b0;
    for (int offset = 1; offset <= NUM_INPUTS; offset++) begin
      int candidate;
      candidate = int'(last_grant_q) + offset;
      if (candidate >= NUM_INPUTS) candidate = candidate - NUM_INPUTS;
      if (!grant_found && waiting[candidate]) begin
        grant_found = 1'b1;
        grant_index = 2'(candidate);
      end
    end
  end

  always_comb begin
    take = '0;
    if (load && grant_found) take[grant_index] = 1'b1;
  end

  assign host_mgr_ack_ready = take[INPUT_MGR];
  assign host_search_ack_ready = take[INPUT_SEARCH];
  assign ack_dispatch_ready = take[INPUT_DISPATCH];

  always_comb begin
    case (grant_index)
      2'(INPUT_MGR): chosen = mgr_host_ack;
      2'(INPUT_SEARCH): chosen = search_host_ack;
      default: chosen = dispatch_ack;
    endcase
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      record_valid_q <= 1'b0;
      record_q <= '0;
      last_grant_q <= 2'(NUM_INPUTS - 1);
      ack_regs_rejected <= 1'b0;
    end else begin
      ack_regs_rejected <= 1'b0;
      if (take != '0) begin
        record_valid_q <= 1'b1;
        last_grant_q <= grant_index;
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
