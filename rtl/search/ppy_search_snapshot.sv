// Snapshot RAM, written by the capture and replayed one sample a clock
module ppy_search_snapshot
  import ppy_pkg::*;
  import ppy_search_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Capture
    input logic                      capturing,
    input logic                      capture_started,
    input sample_time_t              capture_s0,
    input logic                      snap_valid,
    input logic         [WORD_W-1:0] snap_data,

    // Validity
    input  logic                              invalidate,
    input  logic                              commit,
    input  logic         [  DECIMATION_W-1:0] commit_decimation,
    input  logic         [SNAP_SAMPLES_W-1:0] commit_samples,
    output logic                              snapshot_valid,
    output logic         [  DECIMATION_W-1:0] snapshot_decimation,
    output logic         [SNAP_SAMPLES_W-1:0] snapshot_samples,
    output sample_time_t                      snapshot_s0,

    // Replay, levels one clock after the read
    input  logic                             read,
    input  logic        [SNAP_SAMPLES_W-1:0] read_sample,
    output logic signed [  SNAP_LEVEL_W-1:0] replay_i,
    output logic signed [  SNAP_LEVEL_W-1:0] replay_q
);

  logic [SNAP_ADDR_W-1:0] write_addr_q;
  logic write;
  logic enable;
  logic [SNAP_ADDR_W-1:0] addr;
  logic [WORD_W-1:0] read_data;
  logic [3:0] slot_q;
  logic [3:0] code;

  function automatic logic signed [SNAP_LEVEL_W-1:0] snap_level(logic sign, logic magnitude);
    logic signed [SNAP_LEVEL_W-1:0] size;
    size = magnitude ? SNAP_LEVEL_W'(3) : SNAP_LEVEL_W'(1);
    return sign ? -size : size;
  endfunction

  assign write  = capturing && snap_valid;
  assign enable = write || read;
  assign addr   = write ? write_addr_q : SNAP_ADDR_W'(read_sample >> 4);

  always_ff @(posedge clk) begin
    if (capturing && capture_started) write_addr_q <= '0;
    else if (write) write_addr_q <= write_addr_q + 1'b1;
    if (capturing && capture_started) snapshot_s0 <= capture_s0;
  end

  ppy_ram_1p #(
      .DEPTH(SNAP_WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (enable),
      .we   (write),
      .addr (addr),
      .wdata(snap_data),
      .rdata(read_data)
  );

  always_ff @(posedge clk) begin
    slot_q <= read_sample[3:0];
  end

  assign code = 4'(read_data >> (4 * slot_q));
  assign replay_i = snap_level(code[1], code[0]);
  assign replay_q = snap_level(code[3], code[2]);

  // An invalidation in the commit clock wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) snapshot_valid <= 1'b0;
    else if (invalidate) snapshot_valid <= 1'b0;
    else if (commit) snapshot_valid <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      snapshot_decimation <= commit_decimation;
      snapshot_samples <= commit_samples;
    end
  end

endmodule
