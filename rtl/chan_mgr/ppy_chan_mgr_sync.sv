// Channel manager secondary sync side.
//
// Follows every syncing channel through restart, job, result and wipe. A job
// goes to the sync unit once the restart swap is reported, and a result whose
// task number is still the channel's is held until the shadow is free, when
// the wipe shadow is written with the follow-on settings kept since the SYNC.
// STOP and TRK on a syncing channel queue one cancel ahead of any new job.
module ppy_chan_mgr_sync
  import ppy_pkg::*;
  import ppy_chan_mgr_pkg::*;
#(
    parameter int NUM_CHANNELS = 48
) (
    input logic core_clk,
    input logic core_rst_n,
    input logic core_ready,

    // Sync unit
    output logic         mgr_sync_job_valid,
    input  logic         sync_mgr_job_ready,
    output sync_job_t    mgr_sync_job,
    input  logic         sync_mgr_long_busy,
    input  logic         sync_mgr_result_valid,
    output logic         mgr_sync_result_ready,
    // The peak magnitudes go to the host in the SYNC record only
    /* verilator lint_off UNUSEDSIGNAL */
    input  sync_result_t sync_mgr_result,
    /* verilator lint_on UNUSEDSIGNAL */

    // Channel events, only a few fields of these structs are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cmd_write_t                      cmd_write,
    input logic                            swap_write,
    input swap_report_t                    swap,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            land_enable,
    input logic         [NUM_CHANNELS-1:0] protected_mask,
    input logic         [NUM_CHANNELS-1:0] shadow_pending,
    input task_t                           task_id       [NUM_CHANNELS],
    input generation_t                     generation    [NUM_CHANNELS],
    input sec_cfg_t                        sec_active    [NUM_CHANNELS],

    // To the executor and the store
    output sync_phase_e                    sync_phase      [NUM_CHANNELS],
    output logic        [   SEC_LEN_W-1:0] sync_advance    [NUM_CHANNELS],
    output logic                           long_claim,
    output logic                           cancel_pending,
    output logic                           cancel_request,
    output logic                           wipe_write_valid,
    output wipe_write_t                    wipe_write,
    // Read by the unit testbench only
    /* verilator lint_off UNUSEDSIGNAL */
    output logic        [NUM_CHANNELS-1:0] result_drop
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  sync_phase_e                    phase_q            [NUM_CHANNELS];
  logic        [             2:0] k_q                [NUM_CHANNELS];
  logic        [NUM_CHANNELS-1:0] long_q;
  logic        [   SEC_LEN_W-1:0] advance_q          [NUM_CHANNELS];
  logic        [NUM_CHANNELS-1:0] polarity_q;

  // Cancel and job port
  channel_t                       cancel_channel_q;
  logic        [NUM_CHANNELS-1:0] job_due;
  logic        [NUM_CHANNELS-1:0] job_pick;
  logic                           job_load;
  logic        [     INDEX_W-1:0] job_index;
  logic                           job_found;

  // Results
  logic                           result_take;
  logic                           result_in_range;
  logic        [     INDEX_W-1:0] result_index;
  logic                           result_match;

  // Wipe writer
  logic        [NUM_CHANNELS-1:0] wipe_ready;
  logic        [     INDEX_W-1:0] wipe_index;
  logic                           wipe_found;
  logic                           wipe_read_q;
  logic        [     INDEX_W-1:0] wipe_index_q;
  loop_cfg_t                      followon_read_data;
  logic                           cmd_touches_wipe;

  // Channel writes of this clock, from the executor
  logic        [NUM_CHANNELS-1:0] cmd_sync_mask;
  logic        [NUM_CHANNELS-1:0] cmd_end_mask;
  logic        [NUM_CHANNELS-1:0] swap_mask;

  always_comb begin
    cmd_sync_mask = '0;
    cmd_end_mask = '0;
    swap_mask = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      cmd_sync_mask[c] = cmd_write.sync && (cmd_write.channel == CHAN_W'(c));
      cmd_end_mask[c] = (cmd_write.stop || cmd_write.start) && (cmd_write.channel == CHAN_W'(c));
      swap_mask[c] = swap_write && (swap.channel == CHAN_W'(c));
    end
  end

  assign sync_phase   = phase_q;
  assign sync_advance = advance_q;

  // The spare regions stay claimed from a long SYNC until its result or cancel
  always_comb begin
    long_claim = sync_mgr_long_busy;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (long_q[c] && (phase_q[c] inside {SYNC_RESTART, SYNC_JOB, SYNC_RUN})) long_claim = 1'b1;
    end
  end

  // Job pick, lowest channel first
  always_comb begin
    job_found = 1'b0;
    job_index = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      job_due[c] = phase_q[c] == SYNC_JOB;
      if (job_due[c] && !job_found) begin
        job_found = 1'b1;
        job_index = INDEX_W'(c);
      end
    end
  end

  assign cancel_request = (cmd_write.stop || cmd_write.start)
      && (cmd_write.channel < CHAN_W'(NUM_CHANNELS))
      && (phase_q[INDEX_W'(cmd_write.channel)] != SYNC_NONE);

  assign job_load = (!mgr_sync_job_valid || sync_mgr_job_ready) && !cancel_pending && job_found;

  always_comb begin
    job_pick = '0;
    if (job_load) job_pick[job_index] = 1'b1;
  end

  // Job port
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mgr_sync_job_valid <= 1'b0;
      cancel_pending <= 1'b0;
    end else begin
      if (!mgr_sync_job_valid || sync_mgr_job_ready)
        mgr_sync_job_valid <= cancel_pending || job_found;
      if (!mgr_sync_job_valid || sync_mgr_job_ready) cancel_pending <= 1'b0;
      if (cancel_request) cancel_pending <= 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!mgr_sync_job_valid || sync_mgr_job_ready) begin
      mgr_sync_job <= '0;
      if (cancel_pending) begin
        mgr_sync_job.cancel  <= 1'b1;
        mgr_sync_job.channel <= cancel_channel_q;
      end else begin
        mgr_sync_job.channel <= CHAN_W'(job_index);
        mgr_sync_job.task_id <= task_id[job_index];
        mgr_sync_job.generation <= generation[job_index];
        mgr_sync_job.sec_slot <= sec_active[job_index].slot;
        mgr_sync_job.sec_len <= sec_active[job_index].len;
        mgr_sync_job.k_periods <= k_q[job_index];
      end
    end
    if (cmd_write.stop || cmd_write.start) cancel_channel_q <= cmd_write.channel;
  end

  // Results are always taken, and one that no longer belongs to a running job is dropped
  assign mgr_sync_result_ready = core_ready;
  assign result_take = sync_mgr_result_valid && mgr_sync_result_ready;
  assign result_in_range = sync_mgr_result.channel < CHAN_W'(NUM_CHANNELS);
  assign result_index = result_in_range ? INDEX_W'(sync_mgr_result.channel) : '0;
  assign result_match = result_take && result_in_range && (phase_q[result_index] == SYNC_RUN)
      && (sync_mgr_result.task_id == task_id[result_index]);

  always_comb begin
    result_drop = '0;
    if (result_take && !result_match && result_in_range) result_drop[result_index] = 1'b1;
  end

  // Wipe writer: pick a channel with its result in and its shadow free, read
  // its follow-on settings, and write in the next clock if the slot is not
  // held and nothing else takes the channel or the bank RAM then. A write that
  // loses is simply retried. The pick leaves the slot test to the write clock
  // to keep the correlator's slot decode off the RAM address path.
  always_comb begin
    wipe_found = 1'b0;
    wipe_index = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      wipe_ready[c] = (phase_q[c] == SYNC_RESULT) && !shadow_pending[c];
      if (wipe_ready[c] && !wipe_found) begin
        wipe_found = 1'b1;
        wipe_index = INDEX_W'(c);
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wipe_read_q  <= 1'b0;
      wipe_index_q <= '0;
    end else begin
      wipe_read_q  <= wipe_found && !wipe_write_valid;
      wipe_index_q <= wipe_index;
    end
  end

  assign cmd_touches_wipe = (cmd_write.recfg || cmd_write.stop || cmd_write.start || cmd_write.sync)
      && (cmd_write.channel == CHAN_W'(wipe_index_q));
  assign wipe_write_valid = wipe_read_q && wipe_ready[wipe_index_q]
      && !protected_mask[wipe_index_q] && !land_enable && !cmd_write.recfg && !cmd_touches_wipe;
  assign wipe_write = '{
          channel: CHAN_W'(wipe_index_q),
          polarity: polarity_q[wipe_index_q],
          loop: followon_read_data
      };

  // Follow-on tcoh and bandwidths, from the SYNC until the wipe
  ppy_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(loop_cfg_t)),
      .SMALL_MACROS(1'b1)
  ) u_followon_ram (
      .clk       (core_clk),
      .write_en  (cmd_write.sync),
      .write_addr(INDEX_W'(cmd_write.channel)),
      .write_data(cmd_write.shadow.loop),
      .read_en   (wipe_found),
      .read_addr (wipe_index),
      .read_data (followon_read_data)
  );

  // Per-channel progress, a STOP or TRK ends the sync in any step
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) phase_q[c] <= SYNC_NONE;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        case (phase_q[c])
          SYNC_RESTART: if (swap_mask[c]) phase_q[c] <= SYNC_JOB;
          SYNC_JOB: if (job_pick[c]) phase_q[c] <= SYNC_RUN;
          SYNC_RUN: if (result_match && (result_index == INDEX_W'(c))) phase_q[c] <= SYNC_RESULT;
          SYNC_RESULT:
          if (wipe_write_valid && (wipe_index_q == INDEX_W'(c))) phase_q[c] <= SYNC_WIPE;
          SYNC_WIPE: if (swap_mask[c]) phase_q[c] <= SYNC_NONE;
          default: ;
        endcase
        if (cmd_sync_mask[c]) phase_q[c] <= SYNC_RESTART;
        if (cmd_end_mask[c]) phase_q[c] <= SYNC_NONE;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (cmd_sync_mask[c]) begin
        k_q[c] <= cmd_write.sync_k;
        long_q[c] <= cmd_write.sync_sec.len > SEC_LEN_W'(SYNC_REGION_ENTRIES);
      end
      if (result_match && (result_index == INDEX_W'(c))) begin
        advance_q[c]  <= sync_mgr_result.delay;
        polarity_q[c] <= sync_mgr_result.polarity;
      end
    end
  end

endmodule
