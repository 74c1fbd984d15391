// Cycle model of an ASAP7 two-port fakeregfile tile
module ppy_tile_1r1w_model #(
    parameter  string NAME   = "tile",
    parameter  int    DEPTH  = 64,
    parameter  int    WIDTH  = 8,
    localparam int    ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] memory[DEPTH];
  logic read_held;
  bit hold_on_idle;
  longint unsigned reads;
  longint unsigned writes;
  longint unsigned collisions;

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
    collisions = 0;
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
      writes <= writes + 1;
    end
  end

  // Read data as in the one-port model. The timing view gives no result for a
  // read and a write of one address at one edge, so that read returns random
  // bits and is counted. The ports are compared at the rclk edge, which is
  // exact only while rclk and wclk are one net, as in the wrapper.
  always @(posedge rclk) begin
    if (ren_in && wen_in && raddr_in == waddr_in) begin
      rdata_out <= noise_word(noise);
      noise <= noise + 64'h9e37_79b9_7f4a_7c15;
      read_held <= 1'b1;
      reads <= reads + 1;
      collisions <= collisions + 1;
    end else if (ren_in) begin
      rdata_out <= memory[raddr_in];
      read_held <= 1'b1;
      reads <= reads + 1;
    end else if (read_held && !hold_on_idle) begin
      rdata_out <= noise_word(noise);
      noise <= noise + 64'h9e37_79b9_7f4a_7c15;
      read_held <= 1'b0;
    end
  end

  final
    $display(
        "ram tile %s %m reads %0d writes %0d collisions %0d", NAME, reads, writes, collisions
    );

endmodule
