// Channel manager: executes TRK, SYNC, RECFG, STOP and LATCH and keeps every
// channel's state, settings, generation, task number and NCO words.
//
// A channel's shadow, NCO words, init and latch fields are never written while
// the correlator holds its slot. The slot is protected from its read until the
// busy window and any swap report end, and every writer here waits on that.
module ppy_chan_mgr
  import ppy_pkg::*;
  import ppy_chan_mgr_pkg::*;
#(
    parameter int NUM_CHANNELS = 48
) (
    input logic core_clk,
    input logic core_rst_n,

    // Commands and acknowledgments
    input  logic host_mgr_cmd_valid,
    output logic mgr_host_cmd_ready,
    input  cmd_t host_mgr_cmd,
    output logic mgr_host_ack_valid,
    input  logic host_mgr_ack_ready,
    output ack_t mgr_host_ack,

    // SWAP records
    output logic    mgr_host_record_valid,
    input  logic    host_mgr_record_ready,
    output record_t mgr_host_record,

    // Correlator
    input  logic         corr_mgr_slot_read,
    input  channel_t     corr_mgr_slot_channel,
    output chan_slot_t   mgr_corr_slot,
    input  logic         corr_mgr_slot_busy,
    input  channel_t     corr_mgr_slot_busy_channel,
    input  logic         corr_mgr_block_valid,
    input  block_index_t corr_mgr_block,
    input  logic         corr_mgr_swap_valid,
    input  swap_report_t corr_mgr_swap,

    // Loop updates
    input  logic        loops_mgr_update_valid,
    output logic        mgr_loops_update_ready,
    input  nco_update_t loops_mgr_update,

    // Search result table lookups for TRK from an ACQ
    output logic                         mgr_search_lookup_valid,
    output logic         [ACQ_TAG_W-1:0] mgr_search_lookup_tag,
    output logic         [          1:0] mgr_search_lookup_peak,
    input  logic                         search_mgr_lookup_valid,
    input  logic                         search_mgr_lookup_found,
    input  acq_handoff_t                 search_mgr_lookup,

    // Secondary sync jobs and results
    output logic         mgr_sync_job_valid,
    input  logic         sync_mgr_job_ready,
    output sync_job_t    mgr_sync_job,
    input  logic         sync_mgr_long_busy,
    input  logic         sync_mgr_result_valid,
    output logic         mgr_sync_result_ready,
    input  sync_result_t sync_mgr_result
);

  logic                                core_ready;

  // Block tracking and slot protection
  logic                                blocks_seen;
  logic                                block_started;
  block_index_t                        block_now;
  block_index_t                        block_next;
  logic         [    NUM_CHANNELS-1:0] read_this_block;
  logic         [    NUM_CHANNELS-1:0] read_mask;
  logic         [    NUM_CHANNELS-1:0] previous_read_mask;
  logic         [    NUM_CHANNELS-1:0] busy_mask;
  logic         [    NUM_CHANNELS-1:0] swap_mask;
  logic         [    NUM_CHANNELS-1:0] protected_mask;

  // Between the parts
  channel_t                            cmd_channel;
  chan_view_t                          cmd_view;
  block_index_t                        latch_block;
  logic         [    NUM_CHANNELS-1:0] running_at_latch;
  logic         [    NUM_CHANNELS-1:0] latch_write_mask;
  cmd_write_t                          cmd_write;
  logic                                land_enable;
  start_entry_t                        stage;
  logic                                swap_write;
  logic                                swap_at_sec_epoch;
  logic                                update_write;
  nco_update_t                         update_held;
  logic                                update_release;
  task_t                               task_id            [NUM_CHANNELS];
  generation_t                         generation         [NUM_CHANNELS];
  sec_cfg_t                            sec_active         [NUM_CHANNELS];
  sync_phase_e                         sync_phase         [NUM_CHANNELS];
  logic         [       SEC_LEN_W-1:0] sync_advance       [NUM_CHANNELS];
  logic                                long_claim;
  logic                                cancel_pending;
  logic                                cancel_request;
  logic                                wipe_write_valid;
  wipe_write_t                         wipe_write;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                update_match;
  logic         [    NUM_CHANNELS-1:0] guarded_write_mask;
  logic         [    NUM_CHANNELS-1:0] shadow_pending;
  logic         [SHADOW_VERSION_W-1:0] shadow_version     [NUM_CHANNELS];
  logic         [    NUM_CHANNELS-1:0] init_pending;
  block_index_t                        init_block         [NUM_CHANNELS];
  logic                                swap_fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read by the unit testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [    NUM_CHANNELS-1:0] result_drop;
  /* verilator lint_on UNUSEDSIGNAL */

  // Ready after reset
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) core_ready <= 1'b0;
    else core_ready <= 1'b1;
  end

  // Block tracking
  assign block_next = corr_mgr_block_valid ? corr_mgr_block : block_now;

  assign block_started = blocks_seen || corr_mgr_block_valid;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      blocks_seen <= 1'b0;
      block_now <= '0;
      read_this_block <= '0;
    end else begin
      if (corr_mgr_block_valid) blocks_seen <= 1'b1;
      if (corr_mgr_block_valid) begin
        block_now <= corr_mgr_block;
        read_this_block <= read_mask;
      end else begin
        read_this_block <= read_this_block | read_mask;
      end
    end
  end

  // Slot protection
  always_comb begin
    read_mask = '0;
    busy_mask = '0;
    swap_mask = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      read_mask[c] = corr_mgr_slot_read && (corr_mgr_slot_channel == CHAN_W'(c));
      busy_mask[c] = corr_mgr_slot_busy && (corr_mgr_slot_busy_channel == CHAN_W'(c));
      swap_mask[c] = corr_mgr_swap_valid && (corr_mgr_swap.channel == CHAN_W'(c));
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) previous_read_mask <= '0;
    else previous_read_mask <= read_mask;
  end

  // The channel read in the previous clock stays protected, so busy may rise
  // up to two clocks after the read.
  assign protected_mask = read_mask | previous_read_mask | busy_mask | swap_mask;

  assign swap_write = corr_mgr_swap_valid && (corr_mgr_swap.channel < CHAN_W'(NUM_CHANNELS));

  // Writes the correlator must not race
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      guarded_write_mask[c] = latch_write_mask[c]
          || ((cmd_write.recfg || cmd_write.stop || cmd_write.start || cmd_write.sync)
              && cmd_write.channel == CHAN_W'(c))
          || (wipe_write_valid && wipe_write.channel == CHAN_W'(c))
          || (land_enable && stage.channel == CHAN_W'(c))
          || (update_write && update_held.channel == CHAN_W'(c));
    end
  end

  // Commands
  ppy_chan_mgr_exec #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_exec (
      .core_clk               (core_clk),
      .core_rst_n             (core_rst_n),
      .core_ready             (core_ready),
      .host_mgr_cmd_valid     (host_mgr_cmd_valid),
      .mgr_host_cmd_ready     (mgr_host_cmd_ready),
      .host_mgr_cmd           (host_mgr_cmd),
      .mgr_host_ack_valid     (mgr_host_ack_valid),
      .host_mgr_ack_ready     (host_mgr_ack_ready),
      .mgr_host_ack           (mgr_host_ack),
      .block_started          (block_started),
      .block_now              (block_now),
      .block_next             (block_next),
      .read_this_block        (read_this_block),
      .protected_mask         (protected_mask),
      .cmd_channel            (cmd_channel),
      .cmd_view               (cmd_view),
      .latch_block            (latch_block),
      .running_at_latch       (running_at_latch),
      .latch_write_mask       (latch_write_mask),
      .mgr_search_lookup_valid(mgr_search_lookup_valid),
      .mgr_search_lookup_tag  (mgr_search_lookup_tag),
      .mgr_search_lookup_peak (mgr_search_lookup_peak),
      .search_mgr_lookup_valid(search_mgr_lookup_valid),
      .search_mgr_lookup_found(search_mgr_lookup_found),
      .search_mgr_lookup      (search_mgr_lookup),
      .long_claim             (long_claim),
      .cancel_pending         (cancel_pending),
      .cmd_write              (cmd_write),
      .land_enable            (land_enable),
      .stage                  (stage)
  );

  // Channel state
  ppy_chan_mgr_store #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_store (
      .core_clk             (core_clk),
      .core_rst_n           (core_rst_n),
      .corr_mgr_slot_read   (corr_mgr_slot_read),
      .corr_mgr_slot_channel(corr_mgr_slot_channel),
      .mgr_corr_slot        (mgr_corr_slot),
      .block_now            (block_now),
      .swap_write           (swap_write),
      .swap                 (corr_mgr_swap),
      .cmd_write            (cmd_write),
      .land_enable          (land_enable),
      .stage                (stage),
      .update               (update_held),
      .update_write         (update_write),
      .latch_write_mask     (latch_write_mask),
      .latch_block          (latch_block),
      .wipe_write_valid     (wipe_write_valid),
      .wipe_write           (wipe_write),
      .sync_phase           (sync_phase),
      .sync_advance         (sync_advance),
      .cmd_channel          (cmd_channel),
      .cmd_view             (cmd_view),
      .running_at_latch     (running_at_latch),
      .swap_at_sec_epoch    (swap_at_sec_epoch),
      .task_id              (task_id),
      .generation           (generation),
      .sec_active           (sec_active),
      .shadow_pending       (shadow_pending),
      .shadow_version       (shadow_version),
      .init_pending         (init_pending),
      .init_block           (init_block)
  );

  // Loop updates
  ppy_chan_mgr_update #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_update (
      .core_clk              (core_clk),
      .core_rst_n            (core_rst_n),
      .core_ready            (core_ready),
      .loops_mgr_update_valid(loops_mgr_update_valid),
      .mgr_loops_update_ready(mgr_loops_update_ready),
      .loops_mgr_update      (loops_mgr_update),
      .update_held           (update_held),
      .update_release        (update_release),
      .task_id               (task_id),
      .update_match          (update_match),
      .update_write          (update_write),
      .protected_mask        (protected_mask),
      .land_enable           (land_enable)
  );

  // Secondary sync side
  ppy_chan_mgr_sync #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_sync (
      .core_clk             (core_clk),
      .core_rst_n           (core_rst_n),
      .core_ready           (core_ready),
      .mgr_sync_job_valid   (mgr_sync_job_valid),
      .sync_mgr_job_ready   (sync_mgr_job_ready),
      .mgr_sync_job         (mgr_sync_job),
      .sync_mgr_long_busy   (sync_mgr_long_busy),
      .sync_mgr_result_valid(sync_mgr_result_valid),
      .mgr_sync_result_ready(mgr_sync_result_ready),
      .sync_mgr_result      (sync_mgr_result),
      .cmd_write            (cmd_write),
      .swap_write           (swap_write),
      .swap                 (corr_mgr_swap),
      .land_enable          (land_enable),
      .protected_mask       (protected_mask),
      .shadow_pending       (shadow_pending),
      .task_id              (task_id),
      .generation           (generation),
      .sec_active           (sec_active),
      .sync_phase           (sync_phase),
      .sync_advance         (sync_advance),
      .long_claim           (long_claim),
      .cancel_pending       (cancel_pending),
      .cancel_request       (cancel_request),
      .wipe_write_valid     (wipe_write_valid),
      .wipe_write           (wipe_write),
      .result_drop          (result_drop)
  );

  // SWAP records
  ppy_chan_mgr_swap u_swap (
      .core_clk             (core_clk),
      .core_rst_n           (core_rst_n),
      .swap_write           (swap_write),
      .swap                 (corr_mgr_swap),
      .swap_at_sec_epoch    (swap_at_sec_epoch),
      .mgr_host_record_valid(mgr_host_record_valid),
      .host_mgr_record_ready(host_mgr_record_ready),
      .mgr_host_record      (mgr_host_record),
      .swap_fifo_full       (swap_fifo_full)
  );

endmodule
