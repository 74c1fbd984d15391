// Formal harness of the CMD_PUSH refusal in the host register file
//
// Every input is free, including the queue's full flag. A CMD_PUSH write that
// executes while the queue is full must push nothing, answer SLVERR and set
// the sticky overflow bit.
module ppy_host_regs_formal
  import ppy_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           s_axil_awvalid,
    input logic         [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                           s_axil_wvalid,
    input logic         [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic         [            3:0] s_axil_wstrb,
    input logic                           s_axil_bready,
    input logic                           s_axil_arvalid,
    input logic         [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                           s_axil_rready,
    input sample_time_t                   ingress_host_sample_time,
    input logic                           corr_host_block_done,
    input logic         [           13:0] corr_host_block_clocks,
    input logic                           queue_regs_full,
    input logic         [            4:0] queue_regs_level,
    input logic         [   CMD_ID_W-1:0] queue_regs_last_id,
    input logic         [      SEQ_W-1:0] writer_regs_done,
    input logic                           writer_regs_running,
    input logic                           writer_regs_error,
    input logic                           ack_regs_rejected,
    input logic                           fifo_regs_drop,
    input logic         [      SEQ_W-1:0] fifo_regs_drop_count,
    input logic                           search_regs_acq_done,
    input logic                           sync_regs_done,
    input logic                           search_regs_snapshot_valid,
    input logic                           code_host_write_ready
);

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [AXIL_ADDR_W-1:0] CMD_PUSH_ADDR = AXIL_ADDR_W'(16'h0048);

  logic                                         s_axil_awready;
  logic                                         s_axil_wready;
  logic                                         s_axil_bvalid;
  logic        [                1:0]            s_axil_bresp;
  logic                                         s_axil_arready;
  logic                                         s_axil_rvalid;
  logic        [    AXIL_DATA_W-1:0]            s_axil_rdata;
  logic        [                1:0]            s_axil_rresp;
  host_cfg_t                                    host_cfg;
  descriptor_t [NUM_DESCRIPTORS-1:0]            descriptors;
  logic                                         regs_queue_push;
  logic        [                7:0]            regs_queue_opcode;
  logic        [       NUM_ARGS-1:0][ARG_W-1:0] regs_queue_args;
  logic                                         regs_writer_enable;
  logic        [     AXI_ADDR_W-1:6]            regs_writer_base;
  logic        [                4:0]            regs_writer_size_log2;
  logic        [          SEQ_W-1:0]            regs_writer_read;
  logic                                         host_code_write_valid;
  code_write_t                                  host_code_write;
  logic                                         irq;

  ppy_host_regs #(
      .NUM_CHANNELS(8),
      .NUM_LANES   (64)
  ) u_regs (
      .core_clk                  (clk),
      .core_rst_n                (rst_n),
      .s_axil_awvalid            (s_axil_awvalid),
      .s_axil_awready            (s_axil_awready),
      .s_axil_awaddr             (s_axil_awaddr),
      .s_axil_wvalid             (s_axil_wvalid),
      .s_axil_wready             (s_axil_wready),
      .s_axil_wdata              (s_axil_wdata),
      .s_axil_wstrb              (s_axil_wstrb),
      .s_axil_bvalid             (s_axil_bvalid),
      .s_axil_bready             (s_axil_bready),
      .s_axil_bresp              (s_axil_bresp),
      .s_axil_arvalid            (s_axil_arvalid),
      .s_axil_arready            (s_axil_arready),
      .s_axil_araddr             (s_axil_araddr),
      .s_axil_rvalid             (s_axil_rvalid),
      .s_axil_rready             (s_axil_rready),
      .s_axil_rdata              (s_axil_rdata),
      .s_axil_rresp              (s_axil_rresp),
      .host_cfg                  (host_cfg),
      .regs_dispatch_descriptors (descriptors),
      .ingress_host_sample_time  (ingress_host_sample_time),
      .corr_host_block_done      (corr_host_block_done),
      .corr_host_block_clocks    (corr_host_block_clocks),
      .regs_queue_push           (regs_queue_push),
      .regs_queue_opcode         (regs_queue_opcode),
      .regs_queue_args           (regs_queue_args),
      .queue_regs_full           (queue_regs_full),
      .queue_regs_level          (queue_regs_level),
      .queue_regs_last_id        (queue_regs_last_id),
      .regs_writer_enable        (regs_writer_enable),
      .regs_writer_base          (regs_writer_base),
      .regs_writer_size_log2     (regs_writer_size_log2),
      .regs_writer_read          (regs_writer_read),
      .writer_regs_done          (writer_regs_done),
      .writer_regs_running       (writer_regs_running),
      .writer_regs_error         (writer_regs_error),
      .ack_regs_rejected         (ack_regs_rejected),
      .fifo_regs_drop            (fifo_regs_drop),
      .fifo_regs_drop_count      (fifo_regs_drop_count),
      .search_regs_acq_done      (search_regs_acq_done),
      .sync_regs_done            (sync_regs_done),
      .search_regs_snapshot_valid(search_regs_snapshot_valid),
      .host_code_write_valid     (host_code_write_valid),
      .code_host_write_ready     (code_host_write_ready),
      .host_code_write           (host_code_write),
      .irq                       (irq)
  );

  // Reset first
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // CMD_PUSH writes as they execute, the byte offset ignored as the decoder does
  logic push_write;
  logic refused_q;

  assign push_write = u_regs.write_go &&
      u_regs.aw_addr_q[AXIL_ADDR_W-1:2] == CMD_PUSH_ADDR[AXIL_ADDR_W-1:2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) refused_q <= 1'b0;
    else refused_q <= push_write && queue_regs_full;
  end

  regs_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(regs_queue_push && queue_regs_full));

  regs_push_only_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_queue_push == (push_write && !queue_regs_full));

  regs_refused_push_slverr :
  assert property (@(posedge clk) disable iff (!rst_n)
      !refused_q || (s_axil_bvalid && s_axil_bresp == RESP_SLVERR));

  regs_refused_push_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      !refused_q || u_regs.status_queue_overflow_q);

endmodule
