// Small flop FIFO for the loops outputs
module ppy_loop_fifo #(
    parameter  int WIDTH   = 64,
    parameter  int DEPTH   = 4,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    output logic [LEVEL_W-1:0] level,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] entries   [DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic             pop;

  assign out_valid = (level != '0);
  assign out_data = entries[read_ptr];
  assign pop = out_valid && out_ready;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      level     <= '0;
    end else begin
      if (push) write_ptr <= next_ptr(write_ptr);
      if (pop) read_ptr <= next_ptr(read_ptr);
      level <= level + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) entries[write_ptr] <= push_data;
  end

endmodule
