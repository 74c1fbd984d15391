// Assertions on the ingress ports, bound into ppy_ingress

// The assertions use the resets in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset net
/* verilator lint_off SYNCASYNCNET */
module ppy_ingress_checker
  import ppy_pkg::*;
(
    input logic         core_clk,
    input logic         core_rst_n,
    input logic         ingress_corr_block_valid,
    input block_index_t block_index,
    input logic         block_buffer,
    input logic         corr_ingress_read_en,
    input logic         corr_ingress_read_buffer,
    input logic         search_ingress_capture_start,
    input capture_cfg_t search_ingress_capture_cfg,
    input logic         search_ingress_capture_abort,
    input logic         ingress_search_capture_started,
    input logic         ingress_search_snap_valid,
    input logic         ingress_search_capture_done,
    input logic         ingress_search_capture_aborted
);

  // Block sequence
  logic         block_seen;
  block_index_t last_index;
  logic         last_buffer;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      block_seen  <= 1'b0;
      last_index  <= '0;
      last_buffer <= 1'b0;
    end else if (ingress_corr_block_valid) begin
      block_seen  <= 1'b1;
      last_index  <= block_index;
      last_buffer <= block_buffer;
    end
  end

  block_valid_is_pulse :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ingress_corr_block_valid |=> !ingress_corr_block_valid);

  block_index_steps_by_one :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ingress_corr_block_valid && block_seen |-> block_index == last_index + 1'b1);

  block_buffer_alternates :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ingress_corr_block_valid && block_seen |-> block_buffer != last_buffer);

  // The correlator reads only the buffer announced last, never the one being filled
  read_of_announced_buffer :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      corr_ingress_read_en && block_seen && !ingress_corr_block_valid
      |-> corr_ingress_read_buffer == last_buffer);

  // Capture sequence
  logic                      capture_pending;
  logic                      capture_active;
  logic [SNAP_SAMPLES_W-1:0] words_seen;
  logic [SNAP_SAMPLES_W-1:0] words_expected;

  assign words_expected = SNAP_SAMPLES_W'((search_ingress_capture_cfg.samples + 19'd15) >> 4);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      capture_pending <= 1'b0;
      capture_active  <= 1'b0;
      words_seen      <= '0;
    end else begin
      if (search_ingress_capture_abort) begin
        capture_pending <= 1'b0;
        capture_active  <= 1'b0;
      end else if (ingress_search_capture_done || ingress_search_capture_aborted) begin
        capture_active <= 1'b0;
      end else if (ingress_search_capture_started) begin
        capture_pending <= 1'b0;
        capture_active  <= 1'b1;
        words_seen      <= '0;
      end else if (search_ingress_capture_start && !capture_active) begin
        capture_pending <= 1'b1;
      end
      if (ingress_search_snap_valid) words_seen <= words_seen + 1'b1;
    end
  end

  capture_started_when_requested :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ingress_search_capture_started |-> capture_pending);

  snap_word_inside_capture :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ingress_search_snap_valid |-> capture_active);

  capture_end_once :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      !(ingress_search_capture_done && ingress_search_capture_aborted));

  capture_done_after_all_words :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ingress_search_capture_done |-> capture_active && words_seen == words_expected);

  capture_cfg_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      capture_active && !ingress_search_capture_started |-> $stable(
      search_ingress_capture_cfg
  ));

  pulses_last_one_clock :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      (ingress_search_capture_started || ingress_search_capture_done
       || ingress_search_capture_aborted) |=> !(ingress_search_capture_started
       || ingress_search_capture_done || ingress_search_capture_aborted));

endmodule

bind ppy_ingress ppy_ingress_checker u_checker (
    .core_clk                      (core_clk),
    .core_rst_n                    (core_rst_n),
    .ingress_corr_block_valid      (ingress_corr_block_valid),
    .block_index                   (ingress_corr_block.index),
    .block_buffer                  (ingress_corr_block.buffer),
    .corr_ingress_read_en          (corr_ingress_read_en),
    .corr_ingress_read_buffer      (corr_ingress_read_buffer),
    .search_ingress_capture_start  (search_ingress_capture_start),
    .search_ingress_capture_cfg    (search_ingress_capture_cfg),
    .search_ingress_capture_abort  (search_ingress_capture_abort),
    .ingress_search_capture_started(ingress_search_capture_started),
    .ingress_search_snap_valid     (ingress_search_snap_valid),
    .ingress_search_capture_done   (ingress_search_capture_done),
    .ingress_search_capture_aborted(ingress_search_capture_aborted)
);

/* verilator lint_on SYNCASYNCNET */
