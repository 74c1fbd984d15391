// Cycle model of an ASAP7 one-port fakeram tile
module ppy_tile_1p_model #(
    parameter  string NAME   = "tile",
    parameter  int    DEPTH  = 64,
    parameter  int    WIDTH  = 8,
    localparam int    ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory[DEPTH];
  logic read_held;
  bit hold_on_idle;
  longint unsigned reads;
  longint unsigned writes;

  // The random bits come from the model's own generator, so the tiles never
  // disturb the testbench's random sequence.
  logic [63:0] noise;

  function automatic logic [WIDTH-1:0] noise_word(logic [63:0] state);
    logic [WIDTH+63:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 64) begin
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      word = {word[WIDTH-1:0], state};
    end
    return word[WIDTH-1:0];
  endfunction

  initial begin
    hold_on_idle = $test$plusargs("ram_tile_hold");
    noise = 64'h2545_f491_4f6c_dd1d;
    read_held = 1'b0;
    reads = 0;
    writes = 0;
  end

  // The timing view only promises rd_out from the edge that samples a read
  // until the next edge. It gives no read data for a write cycle and no hold
  // over idle edges, so rd_out turns to random bits then. +ram_tile_hold keeps
  // it over idle edges, to tell a client that leans on the hold from one that
  // reads too late.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
      rd_out <= noise_word(noise);
      noise <= noise + 64'h9e37_79b9_7f4a_7c15;
      read_held <= 1'b0;
      writes <= writes + 1;
    end else if (ce_in) begin
      rd_out <= memory[addr_in];
      read_held <= 1'b1;
      reads <= reads + 1;
    end else if (read_held && !hold_on_idle) begin
      rd_out <= noise_word(noise);
      noise <= noise + 64'h9e37_79b9_7f4a_7c15;
      read_held <= 1'b0;
    end
  end

  final $display("ram tile %s %m reads %0d writes %0d", NAME, reads, writes);

endmodule
