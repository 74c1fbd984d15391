// Behavioural models of the ASAP7 fakeram and fakeregfile macros for netlist simulation

`timescale 1ns/1ps

// Read data is valid only in the clock after a read and goes to X otherwise,
// so a consumer that relies on held read data shows up as an X. Define
// PPY_MACRO_HOLD_READ to keep the last read word instead.
module ppy_macro_1p #(
    parameter int WORDS = 256,
    parameter int ADDR_BITS = 8,
    parameter int DATA_BITS = 64
) (
    input clk,
    input ce_in,
    input we_in,
    input [ADDR_BITS-1:0] addr_in,
    input [DATA_BITS-1:0] wd_in,
    output reg [DATA_BITS-1:0] rd_out
);

  reg [DATA_BITS-1:0] memory[0:WORDS-1];

  // A write returns the old word, like the wrapper's flop model. An unknown
  // enable or address spoils whatever it might have written.
  always @(posedge clk) begin
    if (ce_in === 1'b1) rd_out <= memory[addr_in];
`ifdef PPY_MACRO_HOLD_READ
    else if (ce_in !== 1'b0) rd_out <= {DATA_BITS{1'bx}};
`else
    else rd_out <= {DATA_BITS{1'bx}};
`endif

    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (^addr_in === 1'bx)
        for (int word = 0; word < WORDS; word++) memory[word] <= {DATA_BITS{1'bx}};
      else if (ce_in === 1'b1 && we_in === 1'b1) memory[addr_in] <= wd_in;
      else memory[addr_in] <= memory[addr_in] ^ ((memory[addr_in] ^ wd_in) & {DATA_BITS{1'bx}});
    end
  end

endmodule

module ppy_macro_1r1w #(
    parameter int WORDS = 32,
    parameter int ADDR_BITS = 5,
    parameter int DATA_BITS = 46
) (
    input rclk,
    input ren_in,
    input [ADDR_BITS-1:0] raddr_in,
    output reg [DATA_BITS-1:0] rdata_out,
    input wclk,
    input wen_in,
    input [ADDR_BITS-1:0] waddr_in,
    input [DATA_BITS-1:0] wdata_in,
    input [DATA_BITS-1:0] wmask_in
);

  reg [DATA_BITS-1:0] memory[0:WORDS-1];

  always @(posedge rclk) begin
    if (ren_in === 1'b1) rdata_out <= memory[raddr_in];
`ifdef PPY_MACRO_HOLD_READ
    else if (ren_in !== 1'b0) rdata_out <= {DATA_BITS{1'bx}};
`else
    else rdata_out <= {DATA_BITS{1'bx}};
`endif
  end

  // Masked bits keep their value
  wire [DATA_BITS-1:0] merged = (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);

  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (^waddr_in === 1'bx)
        for (int word = 0; word < WORDS; word++) memory[word] <= {DATA_BITS{1'bx}};
      else if (wen_in === 1'b1) memory[waddr_in] <= merged;
      else memory[waddr_in] <= memory[waddr_in] ^ ((memory[waddr_in] ^ merged) & {DATA_BITS{1'bx}});
    end
  end

endmodule

// Macro names
module fakeram7_128x64 (input clk, ce_in, we_in, input [6:0] addr_in, input [63:0] wd_in, output [63:0] rd_out);
  ppy_macro_1p #(128, 7, 64) u_core (.*);
endmodule

module fakeram7_2048x39 (input clk, ce_in, we_in, input [10:0] addr_in, input [38:0] wd_in, output [38:0] rd_out);
  ppy_macro_1p #(2048, 11, 39) u_core (.*);
endmodule

module fakeram7_256x256 (input clk, ce_in, we_in, input [7:0] addr_in, input [255:0] wd_in, output [255:0] rd_out);
  ppy_macro_1p #(256, 8, 256) u_core (.*);
endmodule

module fakeram7_256x32 (input clk, ce_in, we_in, input [7:0] addr_in, input [31:0] wd_in, output [31:0] rd_out);
  ppy_macro_1p #(256, 8, 32) u_core (.*);
endmodule

module fakeram7_256x34 (input clk, ce_in, we_in, input [7:0] addr_in, input [33:0] wd_in, output [33:0] rd_out);
  ppy_macro_1p #(256, 8, 34) u_core (.*);
endmodule

module fakeram7_64x21 (input clk, ce_in, we_in, input [5:0] addr_in, input [20:0] wd_in, output [20:0] rd_out);
  ppy_macro_1p #(64, 6, 21) u_core (.*);
endmodule

module fakeram7_64x25 (input clk, ce_in, we_in, input [5:0] addr_in, input [24:0] wd_in, output [24:0] rd_out);
  ppy_macro_1p #(64, 6, 25) u_core (.*);
endmodule

module fakeram7_64x256 (input clk, ce_in, we_in, input [5:0] addr_in, input [255:0] wd_in, output [255:0] rd_out);
  ppy_macro_1p #(64, 6, 256) u_core (.*);
endmodule

module fakeram7_64x28 (input clk, ce_in, we_in, input [5:0] addr_in, input [27:0] wd_in, output [27:0] rd_out);
  ppy_macro_1p #(64, 6, 28) u_core (.*);
endmodule

module fakeram_256x128 (input clk, ce_in, we_in, input [7:0] addr_in, input [127:0] wd_in, output [127:0] rd_out);
  ppy_macro_1p #(256, 8, 128) u_core (.*);
endmodule

module fakeram_256x64 (input clk, ce_in, we_in, input [7:0] addr_in, input [63:0] wd_in, output [63:0] rd_out);
  ppy_macro_1p #(256, 8, 64) u_core (.*);
endmodule

module fakeram_32x46 (input clk, ce_in, we_in, input [4:0] addr_in, input [45:0] wd_in, output [45:0] rd_out);
  ppy_macro_1p #(32, 5, 46) u_core (.*);
endmodule

module fakeram_512x8 (input clk, ce_in, we_in, input [8:0] addr_in, input [7:0] wd_in, output [7:0] rd_out);
  ppy_macro_1p #(512, 9, 8) u_core (.*);
endmodule

module fakeram_64x20 (input clk, ce_in, we_in, input [5:0] addr_in, input [19:0] wd_in, output [19:0] rd_out);
  ppy_macro_1p #(64, 6, 20) u_core (.*);
endmodule

module fakeram_64x22 (input clk, ce_in, we_in, input [5:0] addr_in, input [21:0] wd_in, output [21:0] rd_out);
  ppy_macro_1p #(64, 6, 22) u_core (.*);
endmodule

module fakeregfile_128x64 (input rclk, ren_in, input [6:0] raddr_in, output [63:0] rdata_out,
                           input wclk, wen_in, input [6:0] waddr_in, input [63:0] wdata_in, wmask_in);
  ppy_macro_1r1w #(128, 7, 64) u_core (.*);
endmodule

module fakeregfile_32x46 (input rclk, ren_in, input [4:0] raddr_in, output [45:0] rdata_out,
                          input wclk, wen_in, input [4:0] waddr_in, input [45:0] wdata_in, wmask_in);
  ppy_macro_1r1w #(32, 5, 46) u_core (.*);
endmodule

module fakeregfile_64x64 (input rclk, ren_in, input [5:0] raddr_in, output [63:0] rdata_out,
                          input wclk, wen_in, input [5:0] waddr_in, input [63:0] wdata_in, wmask_in);
  ppy_macro_1r1w #(64, 6, 64) u_core (.*);
endmodule
