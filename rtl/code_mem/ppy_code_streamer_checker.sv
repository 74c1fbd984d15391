// Streamer checks: no lookup misses its word, and fetches are served in time
// verilator lint_off SYNCASYNCNET
// The properties sample the asynchronous reset in disable iff, which is intended.
module ppy_code_streamer_checker #(
    parameter int POSITION_W  = 14,
    parameter int NUM_LOOKUPS = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                                   enabled_q,
    input logic                                   step_valid,
    input logic [NUM_LOOKUPS-1:0]                 step_use,
    input logic [NUM_LOOKUPS-1:0][POSITION_W-1:0] step_position,
    input logic [ POSITION_W-7:0]                 end_index,
    input logic                                   end_moves,
    input logic                                   end_to_head,
    input logic [ POSITION_W-7:0]                 current_index_q,
    input logic                                   current_valid_q,
    input logic [ POSITION_W-7:0]                 next_index_q,
    input logic                                   next_valid_q,
    input logic                                   head_valid_q,
    input logic                                   read_request,
    input logic                                   read_grant
);

  // Three fetches of the other set plus one clock given to a read port
  localparam int MAX_REQUEST_WAIT = 5;

  logic [NUM_LOOKUPS-1:0] lookup_ok;
  logic                   move_ok;
  logic [            2:0] wait_count_q;

  for (genvar n = 0; n < NUM_LOOKUPS; n++) begin : g_lookup
    logic [POSITION_W-7:0] word_index;
    assign word_index = step_position[n][POSITION_W-1:6];

    always_comb begin
      if (word_index == current_index_q) lookup_ok[n] = current_valid_q;
      else if (word_index == '0) lookup_ok[n] = head_valid_q;
      else lookup_ok[n] = next_valid_q && (word_index == next_index_q);
    end
  end

  assign move_ok = end_to_head ? head_valid_q : (next_valid_q && next_index_q == end_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_count_q <= '0;
    else if (read_request && !read_grant) wait_count_q <= wait_count_q + 3'd1;
    else wait_count_q <= '0;
  end

  // Underrun
  a_lookup_hits :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid && enabled_q |-> &(lookup_ok | ~step_use))
  else $error("streamer underrun: a lookup found no valid word");

  a_window_moves_to_valid_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid && enabled_q && end_moves |-> move_ok)
  else $error("streamer underrun: window moved to a word not yet fetched");

  // Fetch service
  a_request_served :
  assert property (@(posedge clk) disable iff (!rst_n) wait_count_q < 3'(MAX_REQUEST_WAIT))
  else $error("streamer request waited %0d clocks", wait_count_q);

endmodule

bind ppy_code_streamer ppy_code_streamer_checker #(
    .POSITION_W (POSITION_W),
    .NUM_LOOKUPS(NUM_LOOKUPS)
) u_checker (.*);

// verilator lint_on SYNCASYNCNET
