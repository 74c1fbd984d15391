// Ingress unit, from front-end samples to block buffers and snapshot words
module ppy_ingress
  import ppy_pkg::*;
  import ppy_ingress_pkg::*;
(
    input  logic                             fe_clk,
    input  logic                             fe_rst_n,
    input  logic                             fe_valid,
    input  logic         [SAMPLE_CODE_W-1:0] fe_i,
    input  logic         [SAMPLE_CODE_W-1:0] fe_q,
    input  logic                             core_clk,
    input  logic                             core_rst_n,
    input  logic                             host_ingress_two_bit,
    output sample_time_t                     ingress_host_sample_time,
    output logic                             ingress_corr_block_valid,
    output block_info_t                      ingress_corr_block,
    input  logic                             corr_ingress_read_en,
    input  logic                             corr_ingress_read_buffer,
    input  logic         [              6:0] corr_ingress_read_addr,
    output logic         [             63:0] ingress_corr_read_data,
    input  logic                             search_ingress_capture_start,
    input  capture_cfg_t                     search_ingress_capture_cfg,
    input  logic                             search_ingress_capture_abort,
    output logic                             ingress_search_capture_started,
    output sample_time_t                     ingress_search_capture_s0,
    output logic                             ingress_search_snap_valid,
    output logic         [             63:0] ingress_search_snap_data,
    output logic                             ingress_search_capture_done,
    output logic                             ingress_search_capture_aborted,
    output logic                             ingress_search_gap
);

  logic        fifo_sample_valid;
  fe_sample_t  fifo_sample;
  logic        fifo_fe_reset;
  logic        tap_valid;
  sample_tap_t tap;
  logic        tap_fe_reset;

  ppy_ingress_fifo u_fifo (
      .fe_clk           (fe_clk),
      .fe_rst_n         (fe_rst_n),
      .fe_valid         (fe_valid),
      .fe_i             (fe_i),
      .fe_q             (fe_q),
      .core_clk         (core_clk),
      .core_rst_n       (core_rst_n),
      .core_sample_valid(fifo_sample_valid),
      .core_sample      (fifo_sample),
      .core_fe_reset    (fifo_fe_reset)
  );

  ppy_ingress_blocks u_blocks (
      .core_clk                (core_clk),
      .core_rst_n              (core_rst_n),
      .host_ingress_two_bit    (host_ingress_two_bit),
      .sample_valid            (fifo_sample_valid),
      .sample                  (fifo_sample),
      .fe_reset                (fifo_fe_reset),
      .ingress_host_sample_time(ingress_host_sample_time),
      .ingress_corr_block_valid(ingress_corr_block_valid),
      .ingress_corr_block      (ingress_corr_block),
      .corr_ingress_read_en    (corr_ingress_read_en),
      .corr_ingress_read_buffer(corr_ingress_read_buffer),
      .corr_ingress_read_addr  (corr_ingress_read_addr),
      .ingress_corr_read_data  (ingress_corr_read_data),
      .tap_valid               (tap_valid),
      .tap                     (tap),
      .tap_fe_reset            (tap_fe_reset),
      .ingress_search_gap      (ingress_search_gap)
  );

  ppy_snapshot_writer u_snapshot (
      .core_clk                      (core_clk),
      .core_rst_n                    (core_rst_n),
      .tap_valid                     (tap_valid),
      .tap                           (tap),
      .tap_fe_reset                  (tap_fe_reset),
      .search_ingress_capture_start  (search_ingress_capture_start),
      .search_ingress_capture_cfg    (search_ingress_capture_cfg),
      .search_ingress_capture_abort  (search_ingress_capture_abort),
      .ingress_search_capture_started(ingress_search_capture_started),
      .ingress_search_capture_s0     (ingress_search_capture_s0),
      .ingress_search_snap_valid     (ingress_search_snap_valid),
      .ingress_search_snap_data      (ingress_search_snap_data),
      .ingress_search_capture_done   (ingress_search_capture_done),
      .ingress_search_capture_aborted(ingress_search_capture_aborted)
  );

endmodule
