// Formal harness of the dump FIFO inside the loops unit
//
// The correlator side, the manager and the host are free, and the loop engine
// is a stand-in that finishes after a free delay. We follow one dump, picked
// at a free time. Its slot is never written over while it waits, the pop
// that reaches it reads that slot. In the bounded check every dump is zero but
// for a marker bit in its epoch time that only the followed dump sets, and
// the dump read after each pop must carry the marker exactly when that pop
// was the followed one.
module ppy_loops_dump_formal
  import ppy_pkg::*;
  import ppy_loops_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    parameter bit CHECK_DATA   = 1'b0
) (
    input logic  clk,
    input logic  rst_n,
    input logic  host_loops_update_records,
    input logic  corr_loops_dump_valid,
    input dump_t corr_loops_dump,
    input logic  mgr_loops_update_ready,
    input logic  host_loops_record_ready,
    input logic  pick
);

  localparam int SLOT_W = $clog2(NUM_CHANNELS);
  localparam int COUNT_W = SLOT_W + 1;

  logic        loops_corr_dump_ready;
  dump_t       dump_in;
  dump_t       marker_dump;
  logic        start_tracking;
  logic        loops_mgr_update_valid;
  nco_update_t loops_mgr_update;
  logic        loops_host_record_valid;
  record_t     loops_host_record;

  ppy_loops #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_loops (
      .core_clk                 (clk),
      .core_rst_n               (rst_n),
      .host_loops_update_records(host_loops_update_records),
      .corr_loops_dump_valid    (corr_loops_dump_valid),
      .loops_corr_dump_ready    (loops_corr_dump_ready),
      .corr_loops_dump          (dump_in),
      .loops_mgr_update_valid   (loops_mgr_update_valid),
      .mgr_loops_update_ready   (mgr_loops_update_ready),
      .loops_mgr_update         (loops_mgr_update),
      .loops_host_record_valid  (loops_host_record_valid),
      .host_loops_record_ready  (host_loops_record_ready),
      .loops_host_record        (loops_host_record)
  );

  always_comb begin
    marker_dump = '0;
    marker_dump.epoch_time[0] = start_tracking;
    dump_in = CHECK_DATA ? marker_dump : corr_loops_dump;
  end

  // Reset first
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Reference count
  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_q;

  assign push = corr_loops_dump_valid && loops_corr_dump_ready;
  assign pop  = u_loops.dump_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
  end

  // Tracked dump
  logic                tracking_q;
  logic  [COUNT_W-1:0] ahead_q;
  logic  [ SLOT_W-1:0] tracked_slot_q;
  dump_t               tracked_dump_q;
  logic                latch_due_q;
  logic                popped_q;
  logic                tracked_out;

  assign start_tracking = push && pick && !tracking_q;
  assign tracked_out = tracking_q && pop && ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
      tracked_slot_q <= '0;
      tracked_dump_q <= '0;
      latch_due_q <= 1'b0;
      popped_q <= 1'b0;
    end else begin
      latch_due_q <= tracked_out;
      popped_q <= pop;
      if (start_tracking) begin
        tracking_q <= 1'b1;
        ahead_q <= count_q - COUNT_W'(pop);
        tracked_slot_q <= u_loops.dump_write_ptr;
        tracked_dump_q <= dump_in;
      end else if (tracking_q) begin
        if (tracked_out) tracking_q <= 1'b0;
        if (pop && ahead_q != '0) ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Slot of the tracked dump
  dump_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tracking_q && push && u_loops.dump_write_ptr == tracked_slot_q));

  dump_slot_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tracked_out || u_loops.dump_read_ptr == tracked_slot_q);

  dump_tracked_inside :
  assert property (@(posedge clk) disable iff (!rst_n) !tracking_q || ahead_q < count_q);

  // Level and ready
  dump_level_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(u_loops.dump_level) == 32'(count_q));

  dump_ready_while_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      loops_corr_dump_ready == (count_q != COUNT_W'(NUM_CHANNELS)));

  dump_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(NUM_CHANNELS));

  dump_pop_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) !pop || count_q != '0);

  // Latched dump end to end
  dump_read_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(CHECK_DATA && popped_q) || u_loops.fifo_read_data == (latch_due_q ? tracked_dump_q : '0));

  dump_reach_latched :
  cover property (@(posedge clk) rst_n && latch_due_q);

  // Induction strengthening on the FIFO state
  dump_pointer_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(u_loops.dump_write_ptr) + NUM_CHANNELS - 32'(u_loops.dump_read_ptr)) % NUM_CHANNELS
      == 32'(count_q) % NUM_CHANNELS);

  dump_tracked_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tracking_q || (32'(u_loops.dump_read_ptr) + 32'(ahead_q)) % NUM_CHANNELS
      == 32'(tracked_slot_q));

endmodule
