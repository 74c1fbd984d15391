// Protocol and invariant checks of the host unit, bound into ppy_host
// The checker reads only the ID fields of the command and ack structs.
// verilator lint_off UNUSEDSIGNAL
module ppy_host_checker
  import ppy_pkg::*;
#(
    parameter int NUM_SOURCES = 6
) (
    input logic core_clk,
    input logic core_rst_n,

    // Register port
    input logic                   s_axil_awready,
    input logic                   s_axil_wready,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_arready,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,

    // Record master
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic                  m_axi_wlast,
    input logic                  m_axi_bready,
    input logic                  m_axi_bvalid,
    input logic [           1:0] m_axi_bresp,

    // Internal handshakes
    input logic                               regs_queue_push,
    input logic                               queue_regs_full,
    input logic                               dispatch_queue_pop,
    input logic                               queue_dispatch_empty,
    input logic                               host_mgr_cmd_valid,
    input logic                               mgr_host_cmd_ready,
    input cmd_t                               host_mgr_cmd,
    input logic                               mgr_host_ack_valid,
    input logic                               host_mgr_ack_ready,
    input ack_t                               mgr_host_ack,
    input logic                               host_search_cmd_valid,
    input logic                               search_host_cmd_ready,
    input cmd_t                               host_search_cmd,
    input logic                               search_host_ack_valid,
    input logic                               host_search_ack_ready,
    input logic                               dispatch_ack_valid,
    input logic                               ack_dispatch_ready,
    input ack_t                               dispatch_ack,
    input logic [            NUM_SOURCES-1:0] fifo_source_ready,
    input logic                               ack_fifo_record_valid,
    input logic                               fifo_ack_record_ready,
    input logic [$clog2(RECORD_FIFO_DEPTH):0] fifo_level,
    input logic                               writer_fifo_release,
    input logic [                        2:0] writer_outstanding,

    // Record path
    input logic [NUM_SOURCES-1:0] source_fifo_valid,
    input logic [            2:0] writer_fifo_dropped,
    input logic [      SEQ_W-1:0] fifo_regs_drop_count,
    input logic [      SEQ_W-1:0] writer_regs_done,
    input logic [ AXI_ADDR_W-1:6] regs_writer_base,
    input logic [            4:0] regs_writer_size_log2
);

  // Reset seen through a flop, which also keeps the checks off in the first
  // clock after reset
  logic in_reset_q;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) in_reset_q <= 1'b1;
    else in_reset_q <= 1'b0;
  end

  // Nothing ready or valid in reset
  a_reset_quiet :
  assert property (@(posedge core_clk) in_reset_q |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid
      && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  // No acknowledgment or record taken from a unit in reset
  a_units_quiet_in_reset :
  assert property (@(posedge core_clk) in_reset_q |->
      !host_mgr_ack_ready && !host_search_ack_ready && fifo_source_ready == '0);

  // Slave responses hold until taken
  a_b_stable :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_stable :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Master requests hold until taken
  a_aw_stable :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ));

  a_w_stable :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  a_aw_shape :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      m_axi_awvalid |-> m_axi_awid == '0 && m_axi_awlen == 8'(BURST_BEATS - 1)
      && m_axi_awaddr[5:0] == '0);

  // wlast exactly on the eighth beat
  logic [2:0] beat_q;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) beat_q <= '0;
    else if (m_axi_wvalid && m_axi_wready) beat_q <= beat_q + 1'b1;
  end

  a_wlast_on_beat_8 :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      m_axi_wvalid |-> m_axi_wlast == (beat_q == 3'(BURST_BEATS - 1)));

  // Outstanding bursts
  a_outstanding_limit :
  assert property (@(posedge core_clk) disable iff (in_reset_q) writer_outstanding <= 3'd4);

  // Queue and FIFO bounds
  a_queue_no_overflow :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      !(regs_queue_push && queue_regs_full));

  a_queue_no_underflow :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      !(dispatch_queue_pop && queue_dispatch_empty));

  a_fifo_no_overflow :
  assert property (@(posedge core_clk) disable iff (in_reset_q) fifo_level <= ($clog2(
      RECORD_FIFO_DEPTH
  ) + 1)'(RECORD_FIFO_DEPTH));

  a_fifo_no_underflow :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      !(writer_fifo_release && fifo_level == '0));

  // Every command leaves the dispatcher once, in push order
  logic mgr_handover;
  logic search_handover;
  logic local_handover;
  logic [CMD_ID_W-1:0] expected_id_q;
  logic [CMD_ID_W-1:0] handover_id;

  assign mgr_handover = host_mgr_cmd_valid && mgr_host_cmd_ready;
  assign search_handover = host_search_cmd_valid && search_host_cmd_ready;
  assign local_handover = dispatch_ack_valid && ack_dispatch_ready;
  assign handover_id = mgr_handover ? host_mgr_cmd.cmd_id :
      search_handover ? host_search_cmd.cmd_id : dispatch_ack.cmd_id;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) expected_id_q <= '0;
    else if (mgr_handover || search_handover || local_handover)
      expected_id_q <= expected_id_q + 1'b1;
  end

  a_one_handover :
  assert property (@(posedge core_clk) disable iff (in_reset_q) $onehot0(
      {mgr_handover, search_handover, local_handover}
  ));

  a_handover_in_order :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      mgr_handover || search_handover || local_handover |-> handover_id == expected_id_q);

  // Only ACQ and ABORT go to the search
  a_search_opcodes :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      host_search_cmd_valid |-> host_search_cmd.opcode inside {OP_ACQ, OP_ABORT});

  // The manager acknowledges only commands it holds, each once
  localparam int TRACK = 64;
  logic [TRACK-1:0] at_mgr_q;
  logic [$clog2(TRACK)-1:0] sent_slot;
  logic [$clog2(TRACK)-1:0] acked_slot;
  logic mgr_ack_taken;

  assign sent_slot = host_mgr_cmd.cmd_id[$clog2(TRACK)-1:0];
  assign acked_slot = mgr_host_ack.cmd_id[$clog2(TRACK)-1:0];
  assign mgr_ack_taken = mgr_host_ack_valid && host_mgr_ack_ready;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      at_mgr_q <= '0;
    end else begin
      if (mgr_ack_taken) at_mgr_q[acked_slot] <= 1'b0;
      if (mgr_handover) at_mgr_q[sent_slot] <= 1'b1;
    end
  end

  a_mgr_slot_free :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      mgr_handover |-> !at_mgr_q[sent_slot]);

  a_mgr_ack_known :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      mgr_ack_taken |-> at_mgr_q[acked_slot]);

  // The search answers an ACQ only when its capture ends, possibly thousands
  // of commands later, so its command IDs cannot be tracked in a small table.
  // We count instead, and the search may never answer more than it was given.
  int   at_search_q;
  logic search_ack_taken;

  assign search_ack_taken = search_host_ack_valid && host_search_ack_ready;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) at_search_q <= 0;
    else at_search_q <= at_search_q + int'(search_handover) - int'(search_ack_taken);
  end

  a_search_ack_known :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      search_ack_taken |-> at_search_q + int'(search_handover) > 0);

  // Each acknowledgment taken becomes exactly one ACK record
  int acks_in_former_q;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      acks_in_former_q <= 0;
    end else begin
      acks_in_former_q <= acks_in_former_q + int'(mgr_ack_taken) + int'(local_handover)
          + int'(search_host_ack_valid && host_search_ack_ready)
          - int'(ack_fifo_record_valid && fifo_ack_record_ready);
    end
  end

  a_one_record_per_ack :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      acks_in_former_q == int'(ack_fifo_record_valid));

  // Record path. Every record taken from a source is stored or dropped and
  // counted, each burst carries the next sequence number, and RING_DONE
  // moves one record at a time on the OKAY of the burst at its ring slot.
  localparam int SEQ_LSB = $bits(record_type_e) + 8 + GEN_W;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  logic             record_taken;
  logic             record_dropped;
  logic [SEQ_W-1:0] drops_q;
  logic [SEQ_W-1:0] bursts_q;
  logic             b_fire;
  logic             b_okay;
  logic [SEQ_W-1:0] responses_q;
  logic [SEQ_W-1:0] ring_mask;
  logic [SEQ_W-1:0] aw_slot;
  logic [SEQ_W-1:0] slot_queue_q        [4];
  logic [      2:0] slot_count_q;
  logic [SEQ_W-1:0] done_q;
  logic             done_step_allowed_q;

  assign record_taken = |(source_fifo_valid & fifo_source_ready);
  assign record_dropped = record_taken && fifo_level == ($clog2(
      RECORD_FIFO_DEPTH
  ) + 1)'(RECORD_FIFO_DEPTH);
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign b_okay = b_fire && m_axi_bresp != RESP_SLVERR && m_axi_bresp != RESP_DECERR;
  assign ring_mask = (SEQ_W'(1) << regs_writer_size_log2) - 1'b1;
  assign aw_slot = SEQ_W'(m_axi_awaddr[AXI_ADDR_W-1:6] - regs_writer_base) & ring_mask;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      drops_q <= '0;
      bursts_q <= '0;
      responses_q <= '0;
      slot_count_q <= '0;
      done_q <= '0;
      done_step_allowed_q <= 1'b0;
      for (int entry = 0; entry < 4; entry++) slot_queue_q[entry] <= '0;
    end else begin
      drops_q <= drops_q + SEQ_W'(writer_fifo_dropped) + SEQ_W'(record_dropped);
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) bursts_q <= bursts_q + 1'b1;
      if (b_fire) responses_q <= responses_q + 1'b1;
      if (b_fire) begin
        for (int entry = 0; entry < 3; entry++) slot_queue_q[entry] <= slot_queue_q[entry+1];
      end
      if (m_axi_awvalid && m_axi_awready) slot_queue_q[2'(slot_count_q-3'(b_fire))] <= aw_slot;
      slot_count_q <= slot_count_q + 3'(m_axi_awvalid && m_axi_awready) - 3'(b_fire);
      done_q <= writer_regs_done;
      done_step_allowed_q <= b_okay && slot_queue_q[0] == (writer_regs_done & ring_mask);
    end
  end

  a_records_drops_counted :
  assert property (@(posedge core_clk) disable iff (in_reset_q) fifo_regs_drop_count == drops_q);

  a_records_burst_in_order :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      m_axi_wvalid && m_axi_wready && beat_q == '0 |-> m_axi_wdata[SEQ_LSB+:SEQ_W] == bursts_q);

  a_records_done_on_response :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      writer_regs_done != done_q |-> writer_regs_done == done_q + 1'b1 && done_step_allowed_q);

  a_records_done_covers_responses :
  assert property (@(posedge core_clk) disable iff (in_reset_q) writer_regs_done <= responses_q);

endmodule
// verilator lint_on UNUSEDSIGNAL
