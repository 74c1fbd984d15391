// Loop engine stand-in for the dump FIFO proof
//
// It keeps the real engine's handshake, busy from start until done, and
// finishes after a free number of clocks. The result outputs are left
// undriven, and the proof script makes them free.
module ppy_loop_engine
  import ppy_pkg::*;
  import ppy_loops_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                              start,
    output logic                              idle,
    input  complex_sum_t                      start_prompt,
    input  complex_sum_t                      start_early,
    input  complex_sum_t                      start_late,
    input  logic         [          BW_W-1:0] start_pll_bw,
    input  logic         [          BW_W-1:0] start_fll_bw,
    input  logic         [          BW_W-1:0] start_dll_bw,
    input  logic         [TCOH_SAMPLES_W-1:0] start_samples,
    input  logic         [TCOH_SAMPLES_W-1:0] start_next_samples,
    input  logic         [              20:0] start_spacing_product,
    input  logic                              start_boc,
    input  logic                              start_tmboc,
    input  logic         [       EPOCH_W-1:0] start_shortfall,
    input  logic         [              31:0] start_ratio,
    input  logic         [        CHIP_W-1:0] start_code_len,
    input  logic                              start_wiped,
    input  logic                              start_truncated,
    input  logic                              start_same_interval,
    input  loop_state_t                       start_state,
    input  logic                              start_fll_enable,

    output logic               done,
    output logic        [31:0] done_carrier_word,
    output logic        [31:0] done_code_word,
    output logic signed [15:0] done_pll_error,
    output logic signed [15:0] done_fll_error,
    output logic signed [15:0] done_dll_error,
    output loop_state_t        done_state
);

  logic busy_q;
  logic finish_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_q <= 1'b0;
    else if (start) busy_q <= 1'b1;
    else if (done) busy_q <= 1'b0;
  end

  assign idle = !busy_q;
  assign done = busy_q && finish_now;

endmodule
