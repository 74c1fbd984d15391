// Assertions for the lane array, bound into ppy_search_lanes
// The properties sample the asynchronous reset in disable iff, which is intended.
// verilator lint_off SYNCASYNCNET
module ppy_search_lanes_checker
  import ppy_search_pkg::*;
#(
    parameter int NUM_LANES = 512
) (
    input logic clk,
    input logic rst_n,
    input logic sample_valid,
    // Only stream 0 is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic signed [REPLICA_W-1:0] replica_top[NUM_STREAMS],
    input logic shadow_shift,
    input logic signed [REPLICA_W-1:0] shadow_value[NUM_STREAMS],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_SEGMENTS-1:0] segment_valid_q,
    input logic [NUM_SEGMENTS-1:0] segment_first_q,
    input logic [NUM_SEGMENTS-1:0] segment_last_q,
    input logic [NUM_SEGMENTS-1:0] segment_odd_q,
    input logic [NUM_SEGMENTS-1:0] interval_odd_q,
    input logic [$clog2(NUM_LANES):0] unload_left_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic signed [REPLICA_W-1:0] REPLICA_LIMIT = REPLICA_W'(MAX_FOLD);

  // Values of stream 0, which every pass uses, stay within the largest fold
  replica_in_range :
  assert property (sample_valid |-> replica_top[0] >= -REPLICA_LIMIT && replica_top[0] <= REPLICA_LIMIT);
  shadow_in_range :
  assert property (shadow_shift |-> shadow_value[0] >= -REPLICA_LIMIT && shadow_value[0] <= REPLICA_LIMIT);

  // The bias of a segment holds for its whole interval, because the unload
  // takes it off once per segment
  for (genvar segment = 0; segment < NUM_SEGMENTS; segment++) begin : g_segment
    bias_steady :
    assert property (segment_valid_q[segment] && !segment_first_q[segment] |->
        segment_odd_q[segment] == interval_odd_q[segment]);
  end

  // Every segment ends its interval in the same clock, and the capture chain
  // is loaded only after the last lane of the interval before has left it
  segments_together :
  assert property (segment_last_q == '0 || segment_last_q == '1);
  capture_after_unload :
  assert property (segment_last_q[0] |-> unload_left_q <= 2);

endmodule

// verilator lint_on SYNCASYNCNET

bind ppy_search_lanes ppy_search_lanes_checker #(.NUM_LANES(NUM_LANES)) u_lanes_checker (.*);
