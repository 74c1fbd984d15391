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
    input logic [2:0] unload_tag
    /* verilator lint_on UNUSEDSIGNAL */
);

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

  // Refinement cells are read only once the lane array is idle
  cells_after_passes :
  assert property (cell_read |-> post_active && !peaks_read && !replay_valid && !unload_valid);

endmodule

// verilator lint_on SYNCASYNCNET

bind ppy_search ppy_search_checker u_checker (.*);
