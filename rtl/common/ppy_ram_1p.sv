// One-port RAM, behavioural in simulation, ASAP7 fakeram tiles in synthesis
//
// Read data appears one clock after en and is only meaningful in that clock.
// The read data of a write cycle is undefined, because the tiles define
// none. In synthesis a RAM of more than 4,096 bits is built from the one-port
// macro that needs the fewest bits plus a per-macro periphery charge, tiled
// in depth and width.
module ppy_ram_1p #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int NUM_MACROS = 15;

  // Macro geometry
  function automatic int macro_depth(int kind);
    case (kind)
      0: return 256;
      1: return 64;
      2: return 2048;
      3: return 128;
      4: return 256;
      5: return 256;
      6: return 64;
      7: return 64;
      8: return 64;
      9: return 256;
      10: return 256;
      11: return 32;
      12: return 512;
      13: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int macro_width(int kind);
    case (kind)
      0: return 256;
      1: return 256;
      2: return 39;
      3: return 64;
      4: return 32;
      5: return 34;
      6: return 21;
      7: return 25;
      8: return 28;
      9: return 128;
      10: return 64;
      11: return 46;
      12: return 8;
      13: return 20;
      default: return 22;
    endcase
  endfunction

  // The periphery charge of 4,096 bits a macro keeps small RAMs from being
  // split into many narrow macros when a wider one wastes only a few bits.
  function automatic int pick_macro(int depth, int width);
    int best_kind = 0;
    int best_cost = -1;
    for (int kind = 0; kind < NUM_MACROS; kind++) begin
      int rows = (depth + macro_depth(kind) - 1) / macro_depth(kind);
      int cols = (width + macro_width(kind) - 1) / macro_width(kind);
      int tiles = rows * cols;
      int cost = tiles * (macro_depth(kind) * macro_width(kind) + 4096);
      if (best_cost < 0 || cost < best_cost) begin
        best_cost = cost;
        best_kind = kind;
      end
    end
    return best_kind;
  endfunction

  // PPY_RAM_TILES selects the tile branch in simulation, against the
  // testbench's tile models.
`ifdef SYNTHESIS
  localparam bit TILE_BUILD = 1'b1;
`elsif PPY_RAM_TILES
  localparam bit TILE_BUILD = 1'b1;
`else
  localparam bit TILE_BUILD = 1'b0;
`endif
  localparam bit USE_MACROS = TILE_BUILD && (DEPTH * WIDTH > FLOP_LIMIT_BITS);

  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) memory[addr] <= wdata;
        rdata <= memory[addr];
      end
    end

  end else begin : g_macros
    localparam int KIND = pick_macro(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = macro_depth(KIND);
    localparam int MACRO_WIDTH = macro_width(KIND);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [COLS*MACRO_WIDTH-1:0] padded_wdata;
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_q;

    assign macro_addr   = MACRO_ADDR_W'(addr);
    assign padded_wdata = (COLS * MACRO_WIDTH)'(wdata);

    if (ROWS > 1) begin : g_row_select
      assign row = ROW_W'(addr >> MACRO_ADDR_W);
    end else begin : g_single_row
      assign row = '0;
    end

    always_ff @(posedge clk) begin
      if (en) row_q <= row;
    end

    assign rdata = row_rdata[row_q][WIDTH-1:0];

    // Tile array
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_en;
      assign row_en = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign tile_wdata = padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        `define PPY_RAM_1P_TILE(name) \
        name u_macro ( \
            .clk    (clk), \
            .ce_in  (row_en), \
            .we_in  (we), \
            .addr_in(macro_addr), \
            .wd_in  (tile_wdata), \
            .rd_out (tile_rdata) \
        );

        case (KIND)
          0: begin : g_256x256
            `PPY_RAM_1P_TILE(fakeram7_256x256)
          end
          1: begin : g_64x256
            `PPY_RAM_1P_TILE(fakeram7_64x256)
          end
          2: begin : g_2048x39
            `PPY_RAM_1P_TILE(fakeram7_2048x39)
          end
          3: begin : g_128x64
            `PPY_RAM_1P_TILE(fakeram7_128x64)
          end
          4: begin : g_256x32
            `PPY_RAM_1P_TILE(fakeram7_256x32)
          end
          5: begin : g_256x34
            `PPY_RAM_1P_TILE(fakeram7_256x34)
          end
          6: begin : g_64x21
            `PPY_RAM_1P_TILE(fakeram7_64x21)
          end
          7: begin : g_64x25
            `PPY_RAM_1P_TILE(fakeram7_64x25)
          end
          8: begin : g_64x28
            `PPY_RAM_1P_TILE(fakeram7_64x28)
          end
          9: begin : g_256x128
            `PPY_RAM_1P_TILE(fakeram_256x128)
          end
          10: begin : g_256x64
            `PPY_RAM_1P_TILE(fakeram_256x64)
          end
          11: begin : g_32x46
            `PPY_RAM_1P_TILE(fakeram_32x46)
          end
          12: begin : g_512x8
            `PPY_RAM_1P_TILE(fakeram_512x8)
          end
          13: begin : g_64x20
            `PPY_RAM_1P_TILE(fakeram_64x20)
          end
          default:
          begin : g_64x22
            `PPY_RAM_1P_TILE(fakeram_64x22)
          end
        endcase

        `undef PPY_RAM_1P_TILE
      end
    end
  end

endmodule
