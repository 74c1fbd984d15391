// Block and slot schedule of the correlator
//
// A block from the ingress starts NUM_CHANNELS back-to-back slots of
// SLOT_CLOCKS clocks, channel c in slot c, whatever the channels do. The
// block is done when the last slot has written its context back, and the
// clock count from the block's arrival to that point is reported to the host.
module ppy_corr_schedule
  import ppy_pkg::*;
  import ppy_corr_pkg::*;
#(
    parameter int NUM_CHANNELS = 48
) (
    input logic core_clk,
    input logic core_rst_n,

    input logic        ingress_corr_block_valid,
    input block_info_t ingress_corr_block,

    input logic     writeback_valid,
    input channel_t writeback_channel,

    output logic         block_active,
    output block_info_t  block_current,
    output logic         corr_mgr_block_valid,
    output block_index_t corr_mgr_block,

    output logic                       slot_valid,
    output logic     [SLOT_TIME_W-1:0] slot_time,
    output channel_t                   slot_channel,
    output logic                       slot_first,
    output logic                       slot_busy,

    output logic        corr_host_block_done,
    output logic [13:0] corr_host_block_clocks
);

  localparam channel_t LAST_CHANNEL = channel_t'(NUM_CHANNELS - 1);
  localparam logic [SLOT_TIME_W-1:0] LAST_SLOT_TIME = SLOT_TIME_W'(SLOT_CLOCKS - 1);
  localparam logic [SLOT_TIME_W-1:0] BUSY_LAST_TIME = SLOT_TIME_W'(BUSY_LAST_CLOCK);
  localparam logic [13:0] MAX_CLOCKS = '1;

  logic        block_start;
  logic        slots_launch;
  logic        slot_next_opens;
  logic        last_writeback;
  logic [13:0] block_clocks;

  // A block that arrives while one is still in flight is ignored; the
  // checker flags it because the ingress must never do this.
  assign block_start = ingress_corr_block_valid && !block_active;
  assign last_writeback = block_active && writeback_valid && writeback_channel == LAST_CHANNEL;

  // Block state
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      block_active <= 1'b0;
      block_current <= '0;
      corr_mgr_block_valid <= 1'b0;
      corr_mgr_block <= '0;
      slots_launch <= 1'b0;
      block_clocks <= '0;
    end else begin
      corr_mgr_block_valid <= block_start;
      slots_launch <= block_start;
      if (block_start) begin
        block_active   <= 1'b1;
        block_current  <= ingress_corr_block;
        corr_mgr_block <= ingress_corr_block.index;
        block_clocks   <= 14'd1;
      end else if (last_writeback) begin
        block_active <= 1'b0;
      end else if (block_active && block_clocks != MAX_CLOCKS) begin
        block_clocks <= block_clocks + 1'b1;
      end
    end
  end

  // Slot counters
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slot_valid <= 1'b0;
      slot_time <= '0;
      slot_channel <= '0;
    end else if (slots_launch) begin
      slot_valid <= 1'b1;
      slot_time <= '0;
      slot_channel <= '0;
    end else if (slot_valid) begin
      if (slot_time == LAST_SLOT_TIME) begin
        slot_time <= '0;
        if (slot_channel == LAST_CHANNEL) slot_valid <= 1'b0;
        else slot_channel <= slot_channel + 1'b1;
      end else begin
        slot_time <= slot_time + 1'b1;
      end
    end
  end

  // Slot time 0 and the busy window as registers, because both go to the
  // channel manager and straight into its slot read.
  assign slot_next_opens = slots_launch ||
      (slot_valid && slot_time == LAST_SLOT_TIME && slot_channel != LAST_CHANNEL);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slot_first <= 1'b0;
      slot_busy  <= 1'b0;
    end else begin
      slot_first <= slot_next_opens;
      slot_busy  <= slot_next_opens || (slot_busy && slot_time != BUSY_LAST_TIME);
    end
  end

  // Load report
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      corr_host_block_done   <= 1'b0;
      corr_host_block_clocks <= '0;
    end else begin
      corr_host_block_done <= last_writeback;
      if (last_writeback) corr_host_block_clocks <= block_clocks;
    end
  end

endmodule
