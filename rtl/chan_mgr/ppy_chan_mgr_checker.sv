// Channel manager assertions, bound into every ppy_chan_mgr instance
module ppy_chan_mgr_checker
  import ppy_pkg::*;
  import ppy_chan_mgr_pkg::*;
#(
    parameter int NUM_CHANNELS = 48
) (
    input logic core_clk,
    input logic core_rst_n,

    // Whole interface structs come in, the properties look at a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         cmd_valid,
    input logic         cmd_ready,
    input cmd_t         cmd,
    input logic         ack_valid,
    input logic         ack_ready,
    input ack_t         ack,
    input logic         record_valid,
    input logic         record_ready,
    input record_t      record,
    input logic         slot_read,
    input channel_t     slot_channel,
    input logic         slot_busy,
    input channel_t     slot_busy_channel,
    input logic         swap_valid,
    input swap_report_t swap,
    input logic         update_valid,
    input logic         update_ready,
    input nco_update_t  update,
    input logic         lookup_valid,
    input logic         lookup_answer_valid,
    input logic         job_valid,
    input logic         job_ready,
    input sync_job_t    job,
    input logic         long_busy,
    input logic         wipe_write_valid,
    input logic         cancel_pending,
    input logic         cancel_request,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                                update_match,
    input logic         [    NUM_CHANNELS-1:0] guarded_write_mask,
    input block_index_t                        block_now,
    input logic         [    NUM_CHANNELS-1:0] read_this_block,
    input logic         [    NUM_CHANNELS-1:0] shadow_pending,
    input logic         [SHADOW_VERSION_W-1:0] shadow_version    [NUM_CHANNELS],
    input logic         [    NUM_CHANNELS-1:0] init_pending,
    input block_index_t                        init_block        [NUM_CHANNELS],
    input logic                                swap_fifo_full,
    input logic                                land_enable,
    input channel_t                            stage_channel,
    input block_index_t                        stage_start_block
);

  localparam int INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  default clocking @(posedge core_clk);
  endclocking
  default disable iff (!core_rst_n);

  logic    [NUM_CHANNELS-1:0] busy_mask;
  logic    [NUM_CHANNELS-1:0] read_mask;
  logic    [NUM_CHANNELS-1:0] held_mask;
  logic    [NUM_CHANNELS-1:0] held_busy_seen;
  logic    [             1:0] outstanding;
  logic    [    CMD_ID_W-1:0] expected_id        [2];
  opcode_e                    expected_opcode    [2];
  logic                       cmd_taken;
  logic                       ack_taken;
  logic                       lookup_outstanding;

  always_comb begin
    busy_mask = '0;
    read_mask = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      busy_mask[c] = slot_busy && (slot_busy_channel == CHAN_W'(c));
      read_mask[c] = slot_read && (slot_channel == CHAN_W'(c));
    end
  end

  // A slot is held from its read until its busy window ends
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      held_mask <= '0;
      held_busy_seen <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (read_mask[c]) begin
          held_mask[c] <= 1'b1;
          held_busy_seen[c] <= busy_mask[c];
        end else if (held_mask[c] && busy_mask[c]) begin
          held_busy_seen[c] <= 1'b1;
        end else if (held_mask[c] && held_busy_seen[c]) begin
          held_mask[c] <= 1'b0;
        end
      end
    end
  end

  // Command and acknowledgment pairing. A command can be taken while the
  // previous acknowledgment still waits, so up to two are outstanding, and
  // acknowledgments come in command order.
  assign cmd_taken = cmd_valid && cmd_ready;
  assign ack_taken = ack_valid && ack_ready;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      outstanding <= '0;
    end else begin
      if (ack_taken) begin
        expected_id[0] <= expected_id[1];
        expected_opcode[0] <= expected_opcode[1];
      end
      if (cmd_taken) begin
        expected_id[1'(outstanding-2'(ack_taken))] <= cmd.cmd_id;
        expected_opcode[1'(outstanding-2'(ack_taken))] <= cmd.opcode;
      end
      outstanding <= outstanding + 2'(cmd_taken) - 2'(ack_taken);
    end
  end

  command_while_outstanding :
  assert property (cmd_taken |-> (outstanding < 2'd2) || ack_taken)
  else $error("third command accepted before the first was acknowledged");

  ack_without_command :
  assert property (ack_valid |-> outstanding != '0)
  else $error("acknowledgment with no command outstanding");

  ack_matches_command :
  assert property (ack_valid |-> (ack.cmd_id == expected_id[0])
                                 && (ack.opcode == expected_opcode[0]))
  else $error("acknowledgment does not match its command");

  ack_held :
  assert property (ack_valid && !ack_ready |=> ack_valid && $stable(ack))
  else $error("acknowledgment dropped or changed before it was taken");

  record_held :
  assert property (record_valid && !record_ready |=> record_valid && $stable(record))
  else $error("SWAP record dropped or changed before it was taken");

  // No shadow, NCO, init or latch write while the correlator holds the slot
  no_write_in_slot :
  assert property ((guarded_write_mask & (busy_mask | read_mask | (held_mask & ~held_busy_seen)))
                   == '0)
  else $error("channel state written while its slot is busy");

  // An update from a dump of block b must land before the read of block b + 1
  update_in_time :
  assert property (update_valid && update_ready && update_match
                   |-> (update.dump_block + 1'b1 > block_now)
                       || ((update.dump_block + 1'b1 == block_now)
                           && !read_this_block[INDEX_W'(update.channel)]))
  else $error("NCO update for channel %0d landed after its block was read", update.channel);

  // Swap reports only for the shadow version the correlator was given
  swap_matches_shadow :
  assert property (swap_valid && (swap.channel < CHAN_W'(NUM_CHANNELS))
                   |-> shadow_pending[INDEX_W'(swap.channel)]
                       && (swap.shadow_version == shadow_version[INDEX_W'(swap.channel)]))
  else $error("swap report for channel %0d does not match its shadow", swap.channel);

  swap_record_room :
  assert property (swap_valid |-> !swap_fifo_full)
  else $error("SWAP record queue overflow");

  // Correlator reads each channel once a block, after the block is announced
  one_read_per_block :
  assert property (slot_read && (slot_channel < CHAN_W'(NUM_CHANNELS))
                   |-> !read_this_block[INDEX_W'(slot_channel)])
  else $error("channel %0d read twice in block %0d", slot_channel, block_now);

  start_not_missed :
  assert property (slot_read && (slot_channel < CHAN_W'(NUM_CHANNELS))
                   && init_pending[INDEX_W'(slot_channel)] |-> init_block[INDEX_W'(slot_channel)] >= block_now)
  else $error("channel %0d read after its start block", slot_channel);

  // One result table lookup at a time, each answered once
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) lookup_outstanding <= 1'b0;
    else if (lookup_valid) lookup_outstanding <= 1'b1;
    else if (lookup_answer_valid) lookup_outstanding <= 1'b0;
  end

  lookup_one_at_a_time :
  assert property (lookup_valid |-> !lookup_outstanding)
  else $error("result table lookup issued while one is outstanding");

  lookup_answer_expected :
  assert property (lookup_answer_valid |-> lookup_outstanding)
  else $error("result table answer with no lookup outstanding");

  // Sync job port
  job_held :
  assert property (job_valid && !job_ready |=> job_valid && $stable(job))
  else $error("sync job dropped or changed before it was taken");

  long_job_not_while_busy :
  assert property (job_valid && job_ready && !job.cancel
                   && (job.sec_len > SEC_LEN_W'(SYNC_REGION_ENTRIES)) |-> !long_busy)
  else $error("long sync job for channel %0d sent while the spare regions are busy", job.channel);

  cancel_not_lost :
  assert property (cancel_request |-> !cancel_pending)
  else $error("sync cancel requested while the previous one still waits");

  wipe_with_bank_port :
  assert property (wipe_write_valid |-> !land_enable)
  else $error("wipe shadow written in the clock a TRK lands");

  start_lands_in_time :
  assert property (land_enable |-> (stage_start_block > block_now)
                   || ((stage_start_block == block_now) && !read_this_block[INDEX_W'(stage_channel)]))
  else $error("TRK for channel %0d landed after its start block was read", stage_channel);

endmodule

bind ppy_chan_mgr ppy_chan_mgr_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_checker (
    .core_clk           (core_clk),
    .core_rst_n         (core_rst_n),
    .cmd_valid          (host_mgr_cmd_valid),
    .cmd_ready          (mgr_host_cmd_ready),
    .cmd                (host_mgr_cmd),
    .ack_valid          (mgr_host_ack_valid),
    .ack_ready          (host_mgr_ack_ready),
    .ack                (mgr_host_ack),
    .record_valid       (mgr_host_record_valid),
    .record_ready       (host_mgr_record_ready),
    .record             (mgr_host_record),
    .slot_read          (corr_mgr_slot_read),
    .slot_channel       (corr_mgr_slot_channel),
    .slot_busy          (corr_mgr_slot_busy),
    .slot_busy_channel  (corr_mgr_slot_busy_channel),
    .swap_valid         (corr_mgr_swap_valid),
    .swap               (corr_mgr_swap),
    .update_valid       (update_release),
    .update_ready       (1'b1),
    .update             (update_held),
    .lookup_valid       (mgr_search_lookup_valid),
    .lookup_answer_valid(search_mgr_lookup_valid),
    .job_valid          (mgr_sync_job_valid),
    .job_ready          (sync_mgr_job_ready),
    .job                (mgr_sync_job),
    .long_busy          (sync_mgr_long_busy),
    .wipe_write_valid   (wipe_write_valid),
    .cancel_pending     (cancel_pending),
    .cancel_request     (cancel_request),
    .update_match       (update_match),
    .guarded_write_mask (guarded_write_mask),
    .block_now          (block_now),
    .read_this_block    (read_this_block),
    .shadow_pending     (shadow_pending),
    .shadow_version     (shadow_version),
    .init_pending       (init_pending),
    .init_block         (init_block),
    .swap_fifo_full     (swap_fifo_full),
    .land_enable        (land_enable),
    .stage_channel      (stage.channel),
    .stage_start_block  (stage.start_block)
);
