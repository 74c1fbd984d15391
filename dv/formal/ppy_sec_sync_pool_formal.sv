// Formal harness of the secondary sync accumulation pool ownership
//
// Jobs, cancels, prompts, code words and result handshakes are all free.
// Prompts come at least three clocks apart, which the correlator's 136-clock
// slots always give, so the pool write FIFO is never offered a prompt when
// full. Channel c owns region c, and the spare regions above LONG_BASE are
// held by at most one long job, freed on completion, STOP or TRK cancel.
// A cancelled job's writes still in flight land before the next holder's
// first write, so they can never spoil its sums.
module ppy_sec_sync_pool_formal
  import ppy_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    parameter bit CHECK_ENGINE_READ = 1'b1,
    parameter bit ASSUME_OWNERSHIP = 1'b0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       prompt_valid,
    input epoch_prompt_t              prompt,
    input logic                       job_valid,
    input sync_job_t                  job,
    input logic                       result_ready,
    input logic                       record_ready,
    input logic                       code_ready,
    input logic                       code_data_valid,
    input logic          [WORD_W-1:0] code_data
);

  localparam int REGION_ENTRIES = 128;
  localparam int REGION_W = $clog2(REGION_ENTRIES);
  localparam int POOL_ADDR_W = $clog2((NUM_CHANNELS + 16) * REGION_ENTRIES);
  localparam int INDEX_W = $clog2(NUM_CHANNELS);
  localparam logic [POOL_ADDR_W-1:0] LONG_BASE = POOL_ADDR_W'(NUM_CHANNELS * REGION_ENTRIES);

  logic                                job_ready;
  logic                                long_busy;
  logic                                result_valid;
  sync_result_t                        result;
  logic                                code_valid;
  logic         [SECONDARY_ADDR_W-1:0] code_addr;
  logic                                record_valid;
  record_t                             record;

  ppy_sec_sync #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_sync (
      .core_clk                 (clk),
      .core_rst_n               (rst_n),
      .corr_sync_prompt_valid   (prompt_valid),
      .corr_sync_prompt         (prompt),
      .mgr_sync_job_valid       (job_valid),
      .sync_mgr_job_ready       (job_ready),
      .mgr_sync_job             (job),
      .sync_mgr_long_busy       (long_busy),
      .sync_mgr_result_valid    (result_valid),
      .mgr_sync_result_ready    (result_ready),
      .sync_mgr_result          (result),
      .sync_code_read_valid     (code_valid),
      .code_sync_read_ready     (code_ready),
      .sync_code_read_addr      (code_addr),
      .code_sync_read_data_valid(code_data_valid),
      .code_sync_read_data      (code_data),
      .sync_host_record_valid   (record_valid),
      .host_sync_record_ready   (record_ready),
      .sync_host_record         (record)
  );

  // Reset first, prompts three clocks apart, jobs as the manager checks them
  logic started_q = 1'b0;
  logic [1:0] prompt_gap_q = '0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    prompt_gap_q <= prompt_valid ? 2'd2 : (prompt_gap_q != '0 ? prompt_gap_q - 1'b1 : '0);
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (prompt_gap_q != '0) assume (!prompt_valid);
    if (job_valid && !job.cancel) begin
      assume (job.sec_len >= SEC_LEN_W'(2) && job.sec_len <= SEC_LEN_W'(MAX_SEC_LEN));
      assume (job.k_periods != 3'd0);
    end
  end

  // Writers and readers of the pool
  logic                   write;
  logic [POOL_ADDR_W-1:0] write_addr;
  logic [    INDEX_W-1:0] writer;
  logic                   write_spare;
  logic                   read;
  logic [POOL_ADDR_W-1:0] read_addr;
  logic                   holder_writes;

  assign write = u_sync.op_complete;
  assign write_addr = u_sync.pool_addr;
  assign writer = u_sync.op_complete_channel;
  assign write_spare = write_addr >= LONG_BASE;
  assign read = u_sync.engine_pool_read;
  assign read_addr = u_sync.engine_pool_addr;
  assign holder_writes = write && write_spare && u_sync.long_busy_q
      && u_sync.long_channel_q == channel_t'(writer);

  // The holder's first spare write since it took the spare regions
  logic holder_wrote_q;
  logic claim;

  assign claim = u_sync.job_write && !job.cancel && u_sync.job_is_long;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) holder_wrote_q <= 1'b0;
    else if (claim) holder_wrote_q <= 1'b0;
    else if (holder_writes) holder_wrote_q <= 1'b1;
  end

  // Cancel of the holder seen one clock later
  logic holder_cancelled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) holder_cancelled_q <= 1'b0;
    else
      holder_cancelled_q <= u_sync.job_write && job.cancel && u_sync.long_busy_q
        && job.channel == u_sync.long_channel_q;
  end

  // A job lives from its SYNC until its result or its cancel
  logic live_long_q[NUM_CHANNELS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) live_long_q[channel] <= 1'b0;
    end else begin
      if (u_sync.engine_done) live_long_q[INDEX_W'(u_sync.engine_channel)] <= 1'b0;
      if (u_sync.job_write) live_long_q[u_sync.job_index] <= !job.cancel && u_sync.job_is_long;
    end
  end

  // Own regions: a write below LONG_BASE lands in the writer's own region
  logic own_region_write;

  assign own_region_write = !rst_n || !write || write_spare ||
      write_addr[POOL_ADDR_W-1:REGION_W] == (POOL_ADDR_W - REGION_W)'(writer);

  // Spare regions: one live long job at most, and it is the holder
  logic [NUM_CHANNELS-1:0] one_holder;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_holder
    assign one_holder[channel] = !rst_n || !live_long_q[channel] ||
        (u_sync.long_busy_q && u_sync.long_channel_q == channel_t'(channel));
  end

  // Held only by a live long job, so completion, STOP and TRK all free them
  logic held_by_live_job;
  logic freed_on_cancel;

  assign held_by_live_job = !rst_n || !u_sync.long_busy_q ||
      (u_sync.long_channel_q < channel_t'(NUM_CHANNELS) &&
       live_long_q[INDEX_W'(u_sync.long_channel_q)]);
  assign freed_on_cancel = !rst_n || !holder_cancelled_q || !u_sync.long_busy_q;

  // Writes of a replaced spare job land before the holder's first write
  logic stale_writes_first;
  logic no_prompt_loss;

  assign stale_writes_first = !rst_n || !write || !write_spare || holder_writes ||
      !u_sync.long_busy_q || !holder_wrote_q;
  assign no_prompt_loss = !rst_n || !u_sync.fifo_push || !u_sync.fifo_full;

  // The reads proof takes these properties as given. The ownership proof
  // shows them unbounded with abc pdr, and k-induction does not close on them.
  if (ASSUME_OWNERSHIP) begin : g_ownership_given
    assume property (@(posedge clk) own_region_write);
    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
      assume property (@(posedge clk) one_holder[channel]);
    end
    assume property (@(posedge clk) held_by_live_job);
    assume property (@(posedge clk) freed_on_cancel);
    assume property (@(posedge clk) stale_writes_first);
    assume property (@(posedge clk) no_prompt_loss);
  end else begin : g_ownership
    sync_pool_write_own_region :
    assert property (@(posedge clk) own_region_write);

    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
      sync_spare_one_holder :
      assert property (@(posedge clk) one_holder[channel]);
    end

    sync_spare_held_by_live_job :
    assert property (@(posedge clk) held_by_live_job);

    sync_spare_freed_on_cancel :
    assert property (@(posedge clk) freed_on_cancel);

    sync_spare_stale_writes_first :
    assert property (@(posedge clk) stale_writes_first);

    sync_pool_no_prompt_loss :
    assert property (@(posedge clk) no_prompt_loss);
  end

  // The engine reads its own region, or the spare regions while it holds them
  sync_pool_read_owned :
  assert property (@(posedge clk) !CHECK_ENGINE_READ || !rst_n || !read ||
      (read_addr < LONG_BASE &&
       read_addr[POOL_ADDR_W-1:REGION_W] == (POOL_ADDR_W - REGION_W)'(u_sync.engine_channel)) ||
      (read_addr >= LONG_BASE && u_sync.long_busy_q &&
       u_sync.long_channel_q == u_sync.engine_channel));

  // Induction strengthening of the read check. The engine runs a job in
  // JOB_CORR from its own base and length, and reads below the length until
  // its last MAC. A live long job holds the spare regions, and a short one
  // fits its region.
  localparam logic [1:0] JOB_IDLE = 2'd0;
  localparam logic [1:0] JOB_CORR = 2'd3;

  logic [INDEX_W-1:0] engine_index;
  logic               engine_busy;

  assign engine_index = INDEX_W'(u_sync.engine_channel);
  assign engine_busy  = CHECK_ENGINE_READ && rst_n && u_sync.engine_busy;

  sync_engine_channel_range :
  assert property (@(posedge clk) !engine_busy || u_sync.engine_channel < channel_t'(NUM_CHANNELS));

  sync_engine_job_running :
  assert property (@(posedge clk) !engine_busy || u_sync.job_state_q[engine_index] == JOB_CORR);

  sync_engine_base :
  assert property (@(posedge clk) !engine_busy ||
      u_sync.u_engine.base_q == (u_sync.job_long_q[engine_index] ? LONG_BASE :
      POOL_ADDR_W'(engine_index) * POOL_ADDR_W'(REGION_ENTRIES)));

  sync_engine_length :
  assert property (@(posedge clk) !engine_busy ||
      u_sync.u_engine.len_q == u_sync.job_len_q[engine_index]);

  sync_engine_entry :
  assert property (@(posedge clk) !engine_busy ||
      u_sync.u_engine.entry_q < u_sync.u_engine.len_q ||
      (u_sync.u_engine.macs_done_q && u_sync.u_engine.entry_q == u_sync.u_engine.len_q));

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_job
    logic live;

    assign live = CHECK_ENGINE_READ && rst_n && u_sync.job_state_q[channel] != JOB_IDLE;

    sync_job_long_holds_spare :
    assert property (@(posedge clk) !live || !u_sync.job_long_q[channel] ||
        (u_sync.long_busy_q && u_sync.long_channel_q == channel_t'(channel)));

    sync_job_short_fits_region :
    assert property (@(posedge clk) !live || u_sync.job_long_q[channel] ||
        u_sync.job_len_q[channel] <= SEC_LEN_W'(REGION_ENTRIES));

    sync_job_length_range :
    assert property (@(posedge clk) !live ||
        (u_sync.job_len_q[channel] >= SEC_LEN_W'(2) &&
         u_sync.job_len_q[channel] <= SEC_LEN_W'(MAX_SEC_LEN)));
  end

  // Reachability
  logic stale_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stale_seen_q <= 1'b0;
    else if (claim) stale_seen_q <= 1'b0;
    else if (write && write_spare && !holder_writes && u_sync.long_busy_q) stale_seen_q <= 1'b1;
  end

  sync_reach_stale_then_holder :
  cover property (@(posedge clk) rst_n && holder_writes && stale_seen_q);

  sync_reach_own_region_read :
  cover property (@(posedge clk) rst_n && read && read_addr < LONG_BASE);

  // Each pointer of the pool operation FIFO back at the first slot
  logic [2:0] pushes_q;
  logic [2:0] writes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushes_q <= '0;
      writes_q <= '0;
    end else begin
      if (u_sync.fifo_push && pushes_q != '1) pushes_q <= pushes_q + 1'b1;
      if (write && writes_q != '1) writes_q <= writes_q + 1'b1;
    end
  end

  sync_reach_fifo_write_wrap :
  cover property (@(posedge clk) rst_n && u_sync.fifo_push && pushes_q == 3'(NUM_CHANNELS));

  sync_reach_fifo_read_wrap :
  cover property (@(posedge clk) rst_n && write && writes_q == 3'(NUM_CHANNELS));

endmodule
