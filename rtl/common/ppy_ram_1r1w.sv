// Two-port RAM with one read and one write port on one clock
//
// Read data appears one clock after read_en and is only meaningful in that
// clock. A read and a write of one address in one clock leave the read data
// undefined, because the tiles define no result for them.
// In synthesis a RAM of more than 4,096 bits is tiled from the ASAP7
// fakeregfile macros, picked the same way as in ppy_ram_1p. SMALL_MACROS
// puts a smaller RAM in macros too, for one whose flops and read
// multiplexer cost more than the tiles.
module ppy_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    parameter bit SMALL_MACROS = 1'b0,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              write_en,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_en,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int NUM_MACROS = 3;

  // Macro geometry
  function automatic int macro_depth(int kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int macro_width(int kind);
    case (kind)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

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
  localparam bit USE_MACROS = TILE_BUILD && (SMALL_MACROS || DEPTH * WIDTH > FLOP_LIMIT_BITS);

  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (write_en) memory[write_addr] <= write_data;
    end

    always_ff @(posedge clk) begin
      if (read_en) read_data <= memory[read_addr];
    end

  end else begin : g_macros
    localparam int KIND = pick_macro(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = macro_depth(KIND);
    localparam int MACRO_WIDTH = macro_width(KIND);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDR_W-1:0] macro_write_addr;
    logic [MACRO_ADDR_W-1:0] macro_read_addr;
    logic [COLS*MACRO_WIDTH-1:0] padded_write_data;
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_read_data;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_q;

    assign macro_write_addr  = MACRO_ADDR_W'(write_addr);
    assign macro_read_addr   = MACRO_ADDR_W'(read_addr);
    assign padded_write_data = (COLS * MACRO_WIDTH)'(write_data);

    if (ROWS > 1) begin : g_row_select
      assign write_row = ROW_W'(write_addr >> MACRO_ADDR_W);
      assign read_row  = ROW_W'(read_addr >> MACRO_ADDR_W);
    end else begin : g_single_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    always_ff @(posedge clk) begin
      if (read_en) read_row_q <= read_row;
    end

    assign read_data = row_read_data[read_row_q][WIDTH-1:0];

    // Tile array
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_write_en;
      logic row_read_en;
      assign row_write_en = write_en && (write_row == ROW_W'(r));
      assign row_read_en  = read_en && (read_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_write_data;
        logic [MACRO_WIDTH-1:0] tile_read_data;

        assign tile_write_data = padded_write_data[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_read_data[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_read_data;

        // Both macro clocks take the one RAM clock. The write mask is held
        // all ones because the wrapper always writes whole words.
        `define PPY_RAM_1R1W_TILE(name) \
        name u_macro ( \
            .rclk     (clk), \
            .wclk     (clk), \
            .ren_in   (row_read_en), \
            .raddr_in (macro_read_addr), \
            .rdata_out(tile_read_data), \
            .wen_in   (row_write_en), \
            .waddr_in (macro_write_addr), \
            .wdata_in (tile_write_data), \
            .wmask_in ({MACRO_WIDTH{1'b1}}) \
        );

        case (KIND)
          0: begin : g_128x64
            `PPY_RAM_1R1W_TILE(fakeregfile_128x64)
          end
          1: begin : g_64x64
            `PPY_RAM_1R1W_TILE(fakeregfile_64x64)
          end
          default:
          begin : g_32x46
            `PPY_RAM_1R1W_TILE(fakeregfile_32x46)
          end
        endcase

        `undef PPY_RAM_1R1W_TILE
      end
    end
  end

endmodule
