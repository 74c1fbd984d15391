// Order and level checks of the loops output FIFO, bound into ppy_loop_fifo
// verilator lint_off SYNCASYNCNET
// The properties sample the asynchronous reset in disable iff, which is intended.
module ppy_loop_fifo_checker #(
    parameter int WIDTH   = 64,
    parameter int DEPTH   = 4,
    parameter int LEVEL_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic [LEVEL_W-1:0] level,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data
);

  // Reference queue
  logic [WIDTH-1:0] model       [$];
  logic [WIDTH-1:0] model_head;
  int               model_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (out_valid && out_ready && model.size() != 0) void'(model.pop_front());
      if (push) model.push_back(push_data);
    end
  end

  always_comb begin
    model_count = model.size();
    model_head  = (model.size() != 0) ? model[0] : '0;
  end

  a_fifo_level_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(level) == model_count)
  else $error("loop FIFO level %0d, %0d entries held", level, model_count);

  a_fifo_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) model_count <= DEPTH)
  else $error("loop FIFO pushed past its depth");

  a_fifo_valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (model_count != 0))
  else $error("loop FIFO valid does not match its contents");

  a_fifo_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == model_head)
  else $error("loop FIFO head is not the oldest entry");

endmodule

bind ppy_loop_fifo ppy_loop_fifo_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W)
) u_fifo_checker (.*);

// verilator lint_on SYNCASYNCNET
