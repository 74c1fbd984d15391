// ASAP7 fakeram and fakeregfile tiles over the cycle models, with the pin
// names, depths and widths of the platform's LEF and Liberty views

`define PPY_TILE_1P(name, depth, width, addr_w) \
module name ( \
    input  logic              clk, \
    input  logic              ce_in, \
    input  logic              we_in, \
    input  logic [addr_w-1:0] addr_in, \
    input  logic [ width-1:0] wd_in, \
    output logic [ width-1:0] rd_out \
); \
  ppy_tile_1p_model #( \
      .NAME (`"name`"), \
      .DEPTH(depth), \
      .WIDTH(width) \
  ) u_model ( \
      .clk    (clk), \
      .ce_in  (ce_in), \
      .we_in  (we_in), \
      .addr_in(addr_in), \
      .wd_in  (wd_in), \
      .rd_out (rd_out) \
  ); \
endmodule

`define PPY_TILE_1R1W(name, depth, width, addr_w) \
module name ( \
    input  logic              rclk, \
    input  logic              wclk, \
    input  logic              ren_in, \
    input  logic [addr_w-1:0] raddr_in, \
    output logic [ width-1:0] rdata_out, \
    input  logic              wen_in, \
    input  logic [addr_w-1:0] waddr_in, \
    input  logic [ width-1:0] wdata_in, \
    input  logic [ width-1:0] wmask_in \
); \
  ppy_tile_1r1w_model #( \
      .NAME (`"name`"), \
      .DEPTH(depth), \
      .WIDTH(width) \
  ) u_model ( \
      .rclk     (rclk), \
      .wclk     (wclk), \
      .ren_in   (ren_in), \
      .raddr_in (raddr_in), \
      .rdata_out(rdata_out), \
      .wen_in   (wen_in), \
      .waddr_in (waddr_in), \
      .wdata_in (wdata_in), \
      .wmask_in (wmask_in) \
  ); \
endmodule

// One-port tiles
`PPY_TILE_1P(fakeram7_256x256, 256, 256, 8)
`PPY_TILE_1P(fakeram7_64x256, 64, 256, 6)
`PPY_TILE_1P(fakeram7_2048x39, 2048, 39, 11)
`PPY_TILE_1P(fakeram7_128x64, 128, 64, 7)
`PPY_TILE_1P(fakeram7_256x32, 256, 32, 8)
`PPY_TILE_1P(fakeram7_256x34, 256, 34, 8)
`PPY_TILE_1P(fakeram7_64x21, 64, 21, 6)
`PPY_TILE_1P(fakeram7_64x25, 64, 25, 6)
`PPY_TILE_1P(fakeram7_64x28, 64, 28, 6)
`PPY_TILE_1P(fakeram_256x128, 256, 128, 8)
`PPY_TILE_1P(fakeram_256x64, 256, 64, 8)
`PPY_TILE_1P(fakeram_32x46, 32, 46, 5)
`PPY_TILE_1P(fakeram_512x8, 512, 8, 9)
`PPY_TILE_1P(fakeram_64x20, 64, 20, 6)
`PPY_TILE_1P(fakeram_64x22, 64, 22, 6)

// Two-port tiles
`PPY_TILE_1R1W(fakeregfile_128x64, 128, 64, 7)
`PPY_TILE_1R1W(fakeregfile_64x64, 64, 64, 6)
`PPY_TILE_1R1W(fakeregfile_32x46, 32, 46, 5)

`undef PPY_TILE_1P
`undef PPY_TILE_1R1W
