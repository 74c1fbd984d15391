// Formal harness of the loops output FIFO
//
// We follow one entry, picked at a free time, through the FIFO. Its data and
// the number of entries ahead of it are recorded at the push, and the pop that
// empties the count ahead must return that data. The loops unit pushes only
// while the level is below DEPTH, which the harness assumes.
module ppy_loop_fifo_formal #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             out_ready,
    input logic             pick
);

  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [LEVEL_W-1:0] level;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic               pop;

  ppy_loop_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .level    (level),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  assign pop = out_valid && out_ready;

  // Reset first
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (!push || level < LEVEL_W'(DEPTH));
  end

  // Reference count
  logic [LEVEL_W-1:0] count_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else count_q <= count_q + LEVEL_W'(push) - LEVEL_W'(pop);
  end

  // Tracked entry
  logic               tracking_q;
  logic [LEVEL_W-1:0] ahead_q;
  logic [  WIDTH-1:0] tracked_data_q;
  logic [  PTR_W-1:0] tracked_slot_q;
  logic               start_tracking;
  logic               tracked_out;
  logic [LEVEL_W-1:0] ahead_at_push;

  assign start_tracking = push && pick && !tracking_q;
  assign tracked_out = tracking_q && pop && ahead_q == '0;
  assign ahead_at_push = count_q - LEVEL_W'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
      tracked_data_q <= '0;
      tracked_slot_q <= '0;
    end else if (start_tracking) begin
      tracking_q <= 1'b1;
      ahead_q <= ahead_at_push;
      tracked_data_q <= push_data;
      tracked_slot_q <= u_fifo.write_ptr;
    end else if (tracking_q) begin
      if (tracked_out) tracking_q <= 1'b0;
      if (pop && ahead_q != '0) ahead_q <= ahead_q - 1'b1;
    end
  end

  // Order and contents
  fifo_tracked_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tracking_q && ahead_q == '0) || out_data == tracked_data_q);

  fifo_level_matches :
  assert property (@(posedge clk) disable iff (!rst_n) level == count_q);

  fifo_valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count_q != '0));

  fifo_level_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= LEVEL_W'(DEPTH));

  fifo_tracked_inside :
  assert property (@(posedge clk) disable iff (!rst_n) !tracking_q || ahead_q < count_q);

  // Induction strengthening on the FIFO state
  fifo_pointer_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(u_fifo.write_ptr) + DEPTH - 32'(u_fifo.read_ptr)) % DEPTH == 32'(count_q) % DEPTH);

  fifo_tracked_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tracking_q || (32'(u_fifo.read_ptr) + 32'(ahead_q)) % DEPTH == 32'(tracked_slot_q));

endmodule
