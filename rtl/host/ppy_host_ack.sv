// Acknowledgment record former
//
// Turns acknowledgments from the channel manager, the search and the
// dispatcher into ACK records. Waiting inputs are served round robin, and no
// input waits on another, so a dispatcher held on a destination's command
// port cannot block that destination's acknowledgments. The input to serve
// is picked a clock ahead, so every ready is a register.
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

  logic                     record_valid_q;
  record_t                  record_q;
  logic    [           1:0] last_grant_q;
  logic                     load;
  logic    [NUM_INPUTS-1:0] waiting;
  logic    [NUM_INPUTS-1:0] take;
  logic    [NUM_INPUTS-1:0] offer_q;
  logic    [           1:0] offer_index_q;
  logic    [NUM_INPUTS-1:0] candidates;
  logic    [           1:0] rotation;
  logic    [           1:0] grant_index;
  logic                     grant_found;
  logic                     record_valid_next;
  ack_t                     chosen;

  // An input is offered the record register for the next clock when the
  // register will be empty then. Acknowledgments are a few per command, and
  // one every third clock is enough. A waiting input holds its valid, so
  // the one offered is still waiting when the offer arrives.
  assign waiting[INPUT_MGR] = mgr_host_ack_valid;
  assign waiting[INPUT_SEARCH] = search_host_ack_valid;
  assign waiting[INPUT_DISPATCH] = dispatch_ack_valid;
  assign take = offer_q & waiting;
  assign load = take != '0;
  assign record_valid_next = load || (record_valid_q && !fifo_ack_record_ready);

  // Round robin, starting after the last input served
  assign candidates = waiting & ~take;
  assign rotation = load ? offer_index_q : last_grant_q;

  always_comb begin
    grant_index = rotation;
    grant_found = 1'b0;
    for (int offset = 1; offset <= NUM_INPUTS; offset++) begin
      int candidate;
      candidate = int'(rotation) + offset;
      if (candidate >= NUM_INPUTS) candidate = candidate - NUM_INPUTS;
      if (!grant_found && candidates[candidate]) begin
        grant_found = 1'b1;
        grant_index = 2'(candidate);
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      offer_q <= '0;
      offer_index_q <= '0;
    end else begin
      offer_q <= '0;
      if (grant_found && !record_valid_next) begin
        offer_q[grant_index] <= 1'b1;
        offer_index_q <= grant_index;
      end
    end
  end

  assign host_mgr_ack_ready = offer_q[INPUT_MGR];
  assign host_search_ack_ready = offer_q[INPUT_SEARCH];
  assign ack_dispatch_ready = offer_q[INPUT_DISPATCH];

  always_comb begin
    case (offer_index_q)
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
      if (load) begin
        record_valid_q <= 1'b1;
        last_grant_q <= offer_index_q;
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
