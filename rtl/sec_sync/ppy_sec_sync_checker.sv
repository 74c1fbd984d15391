// Protocol and invariant checks of the secondary sync unit, bound into ppy_sec_sync
// verilator lint_off UNUSEDSIGNAL
module ppy_sec_sync_checker
  import ppy_pkg::*;
#(
    parameter  int NUM_CHANNELS    = 48,
    localparam int POOL_ADDR_W     = $clog2((NUM_CHANNELS + 16) * 128),
    localparam int CHANNEL_INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1
) (
    input logic core_clk,
    input logic core_rst_n,

    input logic                                sync_mgr_job_ready,
    input logic                                job_accept,
    input logic                                job_in_range,
    input logic                                job_is_long,
    input sync_job_t                           mgr_sync_job,
    input logic                                long_busy_q,
    input channel_t                            long_channel_q,
    input logic                                fifo_push,
    input logic                                fifo_full,
    input logic                                engine_pool_read,
    input logic                                op_port,
    input logic                                sync_mgr_result_valid,
    input logic                                mgr_sync_result_ready,
    input sync_result_t                        sync_mgr_result,
    input logic                                sync_host_record_valid,
    input logic                                host_sync_record_ready,
    input record_t                             sync_host_record,
    input logic                                sync_code_read_valid,
    input logic                                code_sync_read_ready,
    input logic         [SECONDARY_ADDR_W-1:0] sync_code_read_addr,

    // Accumulation pool
    input logic                           job_write,
    input logic     [CHANNEL_INDEX_W-1:0] job_index,
    input logic                           engine_done,
    input logic                           op_complete,
    input logic     [CHANNEL_INDEX_W-1:0] op_complete_channel,
    input logic     [    POOL_ADDR_W-1:0] pool_addr,
    input logic     [    POOL_ADDR_W-1:0] engine_pool_addr,
    input channel_t                       engine_channel,

    // Job table and engine state
    input logic                      engine_busy,
    input logic [2*NUM_CHANNELS-1:0] job_states,
    input logic                      job_long_q        [NUM_CHANNELS],
    input logic [     SEC_LEN_W-1:0] job_len_q         [NUM_CHANNELS],
    input logic [   POOL_ADDR_W-1:0] engine_base_q,
    input logic [     SEC_LEN_W-1:0] engine_len_q,
    input logic [     SEC_LEN_W-1:0] engine_entry_q,
    input logic                      engine_macs_done_q
);

  logic in_reset_q;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) in_reset_q <= 1'b1;
    else in_reset_q <= 1'b0;
  end

  // Nothing accepted or offered in reset
  a_reset_quiet :
  assert property (@(posedge core_clk) in_reset_q |->
      !sync_mgr_job_ready && !sync_mgr_result_valid && !sync_host_record_valid
      && !sync_code_read_valid);

  // Accumulation never loses a prompt
  a_no_prompt_loss :
  assert property (@(posedge core_clk) disable iff (in_reset_q) fifo_push |-> !fifo_full);

  a_pool_port_exclusive :
  assert property (@(posedge core_clk) disable iff (in_reset_q) engine_pool_read |-> !op_port);

  // Jobs
  a_job_fields :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      job_accept && !mgr_sync_job.cancel |->
      mgr_sync_job.sec_len >= SEC_LEN_W'(2) && mgr_sync_job.sec_len <= SEC_LEN_W'(MAX_SEC_LEN)
      && mgr_sync_job.k_periods != 3'd0);

  a_long_job_while_busy :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      job_accept && job_in_range && !mgr_sync_job.cancel && job_is_long
      |-> !long_busy_q || long_channel_q == mgr_sync_job.channel);

  // Outputs hold until taken
  a_result_hold :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      sync_mgr_result_valid && !mgr_sync_result_ready
      |=> sync_mgr_result_valid && $stable(
      sync_mgr_result
  ));

  a_record_hold :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      sync_host_record_valid && !host_sync_record_ready
      |=> sync_host_record_valid && $stable(
      sync_host_record
  ));

  a_code_request_hold :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      sync_code_read_valid && !code_sync_read_ready
      |=> sync_code_read_valid && $stable(
      sync_code_read_addr
  ));

  a_code_address_range :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      sync_code_read_valid |-> sync_code_read_addr < SECONDARY_ADDR_W'(SECONDARY_WORDS));

  // Pool ownership. Channel c owns region c, and the spare regions above
  // LONG_BASE are held by at most one live long job, freed on completion,
  // STOP and TRK. A job lives from its SYNC until its result or its cancel.
  // Writes of a replaced spare job land before the holder's first write, so
  // they never reach the holder's sums.
  localparam int REGION_W = 7;
  localparam logic [POOL_ADDR_W-1:0] LONG_BASE = POOL_ADDR_W'(NUM_CHANNELS * 128);

  logic write_spare;
  logic holder_writes;
  logic holder_wrote_q;
  logic holder_cancelled_q;
  logic live_long_q[NUM_CHANNELS];

  assign write_spare = pool_addr >= LONG_BASE;
  assign holder_writes = op_complete && write_spare && long_busy_q
      && long_channel_q == channel_t'(op_complete_channel);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      holder_wrote_q <= 1'b0;
      holder_cancelled_q <= 1'b0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) live_long_q[channel] <= 1'b0;
    end else begin
      if (engine_done) live_long_q[CHANNEL_INDEX_W'(engine_channel)] <= 1'b0;
      if (job_write) live_long_q[job_index] <= !mgr_sync_job.cancel && job_is_long;
      if (job_write && !mgr_sync_job.cancel && job_is_long) holder_wrote_q <= 1'b0;
      else if (holder_writes) holder_wrote_q <= 1'b1;
      holder_cancelled_q <= job_write && mgr_sync_job.cancel && long_busy_q
          && mgr_sync_job.channel == long_channel_q;
    end
  end

  a_pool_write_own_region :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      op_complete && !write_spare |->
      pool_addr[POOL_ADDR_W-1:REGION_W] == (POOL_ADDR_W - REGION_W)'(op_complete_channel));

  a_pool_read_owned :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      engine_pool_read |->
      (engine_pool_addr < LONG_BASE && engine_pool_addr[POOL_ADDR_W-1:REGION_W] ==
       (POOL_ADDR_W - REGION_W)'(engine_channel)) ||
      (engine_pool_addr >= LONG_BASE && long_busy_q && long_channel_q == engine_channel));

  // The engine runs a job in JOB_CORR from its own base and length, and
  // reads below the length until its last MAC. A live long job holds the
  // spare regions, and a short one fits its region.
  localparam logic [1:0] JOB_IDLE = 2'd0;
  localparam logic [1:0] JOB_CORR = 2'd3;

  logic [CHANNEL_INDEX_W-1:0] engine_index;
  logic [                1:0] job_state_q  [NUM_CHANNELS];

  assign engine_index = CHANNEL_INDEX_W'(engine_channel);

  // The job states arrive streamed, channel 0 in the top bits, because the
  // checker cannot name the job table's own state type
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_state
    assign job_state_q[channel] = job_states[2*(NUM_CHANNELS-1-channel)+:2];
  end

  a_engine_channel_range :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      engine_busy |-> engine_channel < channel_t'(NUM_CHANNELS));

  a_engine_job_running :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      engine_busy |-> job_state_q[engine_index] == JOB_CORR);

  a_engine_base :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      engine_busy |-> engine_base_q == (job_long_q[engine_index] ? LONG_BASE :
      POOL_ADDR_W'(engine_index) * POOL_ADDR_W'(128)));

  a_engine_length :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      engine_busy |-> engine_len_q == job_len_q[engine_index]);

  a_engine_entry :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      engine_busy |-> engine_entry_q < engine_len_q ||
      (engine_macs_done_q && engine_entry_q == engine_len_q));

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_job
    a_job_long_holds_spare :
    assert property (@(posedge core_clk) disable iff (in_reset_q)
        job_state_q[channel] != JOB_IDLE && job_long_q[channel]
        |-> long_busy_q && long_channel_q == channel_t'(channel));

    a_job_short_fits_region :
    assert property (@(posedge core_clk) disable iff (in_reset_q)
        job_state_q[channel] != JOB_IDLE && !job_long_q[channel]
        |-> job_len_q[channel] <= SEC_LEN_W'(128));

    a_job_length_range :
    assert property (@(posedge core_clk) disable iff (in_reset_q)
        job_state_q[channel] != JOB_IDLE
        |-> job_len_q[channel] >= SEC_LEN_W'(2) && job_len_q[channel] <= SEC_LEN_W'(MAX_SEC_LEN));
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
    a_spare_one_holder :
    assert property (@(posedge core_clk) disable iff (in_reset_q)
        live_long_q[channel] |-> long_busy_q && long_channel_q == channel_t'(channel));
  end

  a_spare_held_by_live_job :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      long_busy_q |-> long_channel_q < channel_t'(NUM_CHANNELS) &&
      live_long_q[CHANNEL_INDEX_W'(long_channel_q)]);

  a_spare_freed_on_cancel :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      holder_cancelled_q |-> !long_busy_q);

  a_spare_stale_writes_first :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      op_complete && write_spare && !holder_writes && long_busy_q |-> !holder_wrote_q);

endmodule
