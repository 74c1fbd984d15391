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

  localparam int BANKS = 4;
  localparam int BANK_W = $clog2(BANKS);
  localparam int BANK_ADDR_W = SNAP_ADDR_W - BANK_W;
  localparam int HALF_W = WORD_W / 2;

  logic [SNAP_ADDR_W-1:0] write_addr_q;
  logic write_q;
  logic [WORD_W-1:0] write_data_q;
  logic [SNAP_ADDR_W-1:0] read_addr;
  logic [BANK_W-1:0] read_bank_q;
  logic [HALF_W-1:0] bank_data[BANKS][2];
  logic [HALF_W-1:0] read_data;
  logic [3:0] slot_q;
  logic [3:0] code;

  function automatic logic signed [SNAP_LEVEL_W-1:0] snap_level(logic sign, logic magnitude);
    logic signed [SNAP_LEVEL_W-1:0] size;
    size = magnitude ? SNAP_LEVEL_W'(3) : SNAP_LEVEL_W'(1);
    return sign ? -size : size;
  endfunction

  // Capture words are registered before the write, because the write
  // enable fans out to every macro of the RAM and the port leaves too little
  // of the clock for both. The last word is written no later than the clock
  // in which the writer reports the capture done, long before any replay read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_q <= 1'b0;
    else write_q <= capturing && snap_valid;
  end

  always_ff @(posedge clk) begin
    write_data_q <= snap_data;
  end

  assign read_addr = SNAP_ADDR_W'(read_sample >> 4);

  always_ff @(posedge clk) begin
    if (capturing && capture_started) write_addr_q <= '0;
    else if (write_q) write_addr_q <= write_addr_q + 1'b1;
    if (capturing && capture_started) snapshot_s0 <= capture_s0;
  end

  // Four banks, each with its own address select, so no address or enable
  // net reaches more than a quarter of the RAM macros. Each bank keeps the
  // low and high eight samples of a word in two RAMs of 32 bits, which fit
  // the deep 2,048-word macro. A read enables only the half it needs, and
  // the read multiplexer then takes 32 bits from 16 macros instead of 64 bits
  // from 64.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_write;
    logic bank_read;
    logic [BANK_ADDR_W-1:0] bank_addr;

    assign bank_write = write_q && write_addr_q[SNAP_ADDR_W-1-:BANK_W] == BANK_W'(bank);
    assign bank_read  = read && read_addr[SNAP_ADDR_W-1-:BANK_W] == BANK_W'(bank);
    assign bank_addr  = bank_write ? write_addr_q[BANK_ADDR_W-1:0] : read_addr[BANK_ADDR_W-1:0];

    for (genvar half = 0; half < 2; half++) begin : g_half
      ppy_ram_1p #(
          .DEPTH(SNAP_WORDS / BANKS),
          .WIDTH(HALF_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_write || (bank_read && read_sample[3] == 1'(half))),
          .we   (bank_write),
          .addr (bank_addr),
          .wdata(write_data_q[half*HALF_W+:HALF_W]),
          .rdata(bank_data[bank][half])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (read) read_bank_q <= read_addr[SNAP_ADDR_W-1-:BANK_W];
  end

  always_ff @(posedge clk) begin
    slot_q <= read_sample[3:0];
  end

  assign read_data = bank_data[read_bank_q][slot_q[3]];
  assign code = 4'(read_data >> (4 * slot_q[2:0]));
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
