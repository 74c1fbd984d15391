// Assertions for the search, bound into ppy_search
// The properties sample the asynchronous reset in disable iff, which is intended.
// verilator lint_off SYNCASYNCNET
module ppy_search_checker
  import ppy_pkg::*;
  import ppy_search_pkg::*;
(
    input logic    core_clk,
    input logic    core_rst_n,
    input logic    search_host_ack_valid,
    input logic    host_search_ack_ready,
    input ack_t    search_host_ack,
    input logic    search_host_record_valid,
    input logic    host_search_record_ready,
    input record_t search_host_record,
    input logic    search_code_read_valid,
    input logic [PRIMARY_ADDR_W-1:0] search_code_read_addr,
    input logic    code_search_read_ready,
    input logic    replay_valid,
    input logic    replay_pass_first,
    input logic    running_ready,
    input logic    replica_swap,
    input logic    preload_done,
    input logic [2:0] queue_count,
    input logic [3:0] ack_count,
    input logic    scan_read,
    input logic    peaks_read,
    input logic    cell_read,
    input logic    scan_bank,
    input logic    unload_valid,
    input logic    post_active,
    input logic    post_run,
    input logic    post_done,
    input logic    sequencer_mul_start,
    input logic    post_mul_start,
    // Only the bank and first-interval bits of the tag are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [2:0] unload_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    // Rates handed to the replica streams and the peak scanner
    input logic    preload_fresh,
    input logic [RATE_W-1:0] preload_rate,
    input logic [RATE_W-1:0] post_rate[NUM_STREAMS],
    input logic    post_refine,
    input logic [1:0] fold_log,
    input logic    bank_done,
    input logic [RATE_W-1:0] scan_rate,
    // Chip carries, replica unit u sub-stream m at bits 8u + 2m
    input logic [1:0] replica_step,
    input logic [1:0] replica_settle,
    input logic [MAX_FOLD-1:0] replica_used,
    input logic [4*MAX_FOLD-1:0] replica_carries,
    input logic    scan_cell_valid,
    input logic    scan_new_bin,
    input logic [1:0] scan_next_carry,
    input logic [1:0] scan_start_carry
);

  localparam int RATE_LIMIT_BIT = 33;

  default clocking cb @(posedge core_clk);
  endclocking
  default disable iff (!core_rst_n);

  // Handshakes hold until taken
  ack_stable :
  assert property (search_host_ack_valid && !host_search_ack_ready |=>
                   search_host_ack_valid && $stable(
      search_host_ack
  ));
  record_stable :
  assert property (search_host_record_valid && !host_search_record_ready |=>
                   search_host_record_valid && $stable(
      search_host_record
  ));
  code_read_stable :
  assert property (search_code_read_valid && !code_search_read_ready |=>
                   search_code_read_valid && $stable(
      search_code_read_addr
  ));

  // Queue and acknowledgment FIFO bounds
  queue_bound :
  assert property (queue_count <= 3'(QUEUE_DEPTH));
  ack_bound :
  assert property (ack_count <= 4'(ACK_FIFO_DEPTH));

  // Whenever the lanes take a sample, the running replica holds its code
  // word and, from two chips before the end of that word, the word after it.
  // Every pass starts on a shadow that is completely preloaded.
  replica_in_time :
  assert property (replay_valid |-> running_ready);
  shadow_in_time :
  assert property (replica_swap |-> preload_done);
  pass_after_swap :
  assert property (replay_pass_first |-> $past(replica_swap));

  // The scanner reads the bank of a finished pass, never one being summed
  banks_apart :
  assert property (scan_read && unload_valid && !unload_tag[1] |-> scan_bank != unload_tag[2]);

  // Post-passes start and end with the lane array idle and are never scanned
  post_run_idle :
  assert property (post_run |-> !replay_valid && !unload_valid);
  post_done_idle :
  assert property (post_done |-> !replay_valid && !unload_valid);
  post_not_scanned :
  assert property (post_active |-> !peaks_read);

  // The bin setup and the post-passes never want the multiplier together
  multiplier_apart :
  assert property (!(sequencer_mul_start && post_mul_start));

  // Rates below 2^33 (top bit clear)
  //
  // A post-pass loads each stream with its own rate, and we check only the
  // streams it uses.
  main_rate_in_range :
  assert property (preload_fresh && !post_active |-> !preload_rate[RATE_LIMIT_BIT]);
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_post_rate
    post_rate_in_range :
    assert property (preload_fresh && post_active && (post_refine || stream < (1 << fold_log)) |->
        !post_rate[stream][RATE_LIMIT_BIT]);
  end
  scan_rate_in_range :
  assert property (bank_done && !post_active |-> !scan_rate[RATE_LIMIT_BIT]);

  // Chip carries of 0, 1 or 2
  for (genvar unit = 0; unit < 2; unit++) begin : g_replica_carry
    for (genvar sub = 0; sub < MAX_FOLD; sub++) begin : g_sub
      replica_carry_at_most_two :
      assert property ((replica_settle[unit] || replica_step[unit]) && replica_used[sub] |->
          replica_carries[2*(MAX_FOLD*unit+sub)+:2] != 2'd3);
    end
  end
  scan_carry_at_most_two :
  assert property (scan_cell_valid |-> scan_next_carry != 2'd3);
  scan_start_carry_at_most_two :
  assert property (bank_done && !post_active && scan_new_bin |-> scan_start_carry != 2'd3);

  // Refinement cells are read only once the lane array is idle
  cells_after_passes :
  assert property (cell_read |-> post_active && !peaks_read && !replay_valid && !unload_valid);

endmodule

// verilator lint_on SYNCASYNCNET

bind ppy_search ppy_search_checker u_checker (
    .*,
    .fold_log        (job.fields.fold_log),
    .replica_step    (u_replica.unit_step),
    .replica_settle  (u_replica.settle_q),
    .replica_used    (u_replica.sub_used),
    .replica_carries ({
      u_replica.g_unit[1].g_sub[3].next_ahead[CODE_FRAC_W+:2],
      u_replica.g_unit[1].g_sub[2].next_ahead[CODE_FRAC_W+:2],
      u_replica.g_unit[1].g_sub[1].next_ahead[CODE_FRAC_W+:2],
      u_replica.g_unit[1].g_sub[0].next_ahead[CODE_FRAC_W+:2],
      u_replica.g_unit[0].g_sub[3].next_ahead[CODE_FRAC_W+:2],
      u_replica.g_unit[0].g_sub[2].next_ahead[CODE_FRAC_W+:2],
      u_replica.g_unit[0].g_sub[1].next_ahead[CODE_FRAC_W+:2],
      u_replica.g_unit[0].g_sub[0].next_ahead[CODE_FRAC_W+:2]
    }),
    .scan_cell_valid (u_peaks.cell_valid),
    .scan_next_carry (u_peaks.next_ahead[CODE_FRAC_W+:2]),
    .scan_start_carry(u_peaks.start_ahead[CODE_FRAC_W+:2])
);
