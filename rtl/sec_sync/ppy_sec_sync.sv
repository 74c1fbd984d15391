// Secondary sync unit
//
// Folds the prompt I of every syncing channel into per-bit sums in a one-port
// accumulation pool, then correlates each finished job against its secondary
// code at every delay and reports the strongest delay. A per-channel job table
// sorts incoming prompts, and the pool writes they cause queue in a FIFO that
// has priority over the correlation engine's reads, so no prompt is lost.
module ppy_sec_sync
  import ppy_pkg::*;
#(
    parameter int NUM_CHANNELS = 48
) (
    input logic core_clk,
    input logic core_rst_n,

    input logic          corr_sync_prompt_valid,
    input epoch_prompt_t corr_sync_prompt,

    input  logic      mgr_sync_job_valid,
    output logic      sync_mgr_job_ready,
    input  sync_job_t mgr_sync_job,

    output logic sync_mgr_long_busy,

    output logic         sync_mgr_result_valid,
    input  logic         mgr_sync_result_ready,
    output sync_result_t sync_mgr_result,

    output logic                        sync_code_read_valid,
    input  logic                        code_sync_read_ready,
    output logic [SECONDARY_ADDR_W-1:0] sync_code_read_addr,
    input  logic                        code_sync_read_data_valid,
    input  logic [          WORD_W-1:0] code_sync_read_data,

    output logic    sync_host_record_valid,
    input  logic    host_sync_record_ready,
    output record_t sync_host_record
);

  localparam int REGION_ENTRIES = 128;
  localparam int SPARE_REGIONS = 16;
  localparam int POOL_DEPTH = (NUM_CHANNELS + SPARE_REGIONS) * REGION_ENTRIES;
  localparam int POOL_ADDR_W = $clog2(POOL_DEPTH);
  localparam int ENTRY_W = 19;
  localparam int SCALED_W = 16;
  localparam int PROMPT_SHIFT = 8;
  localparam int FIFO_DEPTH = NUM_CHANNELS;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int FIFO_LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int CHANNEL_INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam logic [POOL_ADDR_W-1:0] LONG_BASE = POOL_ADDR_W'(NUM_CHANNELS * REGION_ENTRIES);

  typedef enum logic [1:0] {
    JOB_IDLE,
    JOB_ACCUM,
    JOB_QUEUED,
    JOB_CORR
  } job_state_e;

  typedef enum logic [1:0] {
    OP_IDLE,
    OP_ADD,
    OP_WRITE
  } op_state_e;

  typedef struct packed {
    logic [CHANNEL_INDEX_W-1:0] channel;
    logic [POOL_ADDR_W-1:0]     addr;
    logic signed [SCALED_W-1:0] value;
    logic                       first;
  } pool_op_t;

  // Job table
  job_state_e                          job_state_q         [NUM_CHANNELS];
  task_t                               job_task_q          [NUM_CHANNELS];
  logic          [      SEC_LEN_W-1:0] job_len_q           [NUM_CHANNELS];
  logic          [     SEC_SLOT_W-1:0] job_slot_q          [NUM_CHANNELS];
  logic          [                2:0] job_k_q             [NUM_CHANNELS];
  logic                                job_long_q          [NUM_CHANNELS];
  logic          [      SEC_LEN_W-1:0] job_entry_q         [NUM_CHANNELS];
  logic          [                2:0] job_period_q        [NUM_CHANNELS];
  logic          [     FIFO_LEVEL_W:0] job_pending_q       [NUM_CHANNELS];
  generation_t                         job_generation_q    [NUM_CHANNELS];

  logic                                long_busy_q;
  channel_t                            long_channel_q;

  // Job port
  logic                                job_accept;
  logic                                job_in_range;
  logic                                job_is_long;
  logic                                job_blocked;
  logic                                job_write;
  logic          [CHANNEL_INDEX_W-1:0] job_index;

  // Prompt lookup
  logic                                prompt_valid_s0;
  epoch_prompt_t                       prompt_s0;
  logic          [CHANNEL_INDEX_W-1:0] prompt_index;
  logic                                prompt_hit;
  logic                                hit_waiting;
  logic          [      SEC_LEN_W-1:0] hit_entry;
  logic          [                2:0] hit_period;
  logic                                hit_last_entry;
  logic                                hit_last;
  logic                                hit_first_prompt;
  logic signed   [       SCALED_W-1:0] scaled;
  pool_op_t                            hit_op;
  logic                                op_valid_s1;
  pool_op_t                            op_s1;

  // Pool write FIFO
  pool_op_t                            fifo_q              [  FIFO_DEPTH];
  logic          [     FIFO_PTR_W-1:0] fifo_write_q;
  logic          [     FIFO_PTR_W-1:0] fifo_read_q;
  logic          [   FIFO_LEVEL_W-1:0] fifo_level_q;
  logic                                fifo_push;
  logic                                fifo_pop;
  logic                                fifo_full;
  logic                                fifo_empty;
  pool_op_t                            fifo_head;

  // Pool port
  op_state_e                           op_state_q;
  logic          [CHANNEL_INDEX_W-1:0] op_channel_q;
  logic          [    POOL_ADDR_W-1:0] op_addr_q;
  logic signed   [       SCALED_W-1:0] op_value_q;
  logic signed   [        ENTRY_W-1:0] op_sum_q;
  logic                                op_port;
  logic                                pool_en;
  logic                                pool_we;
  logic          [    POOL_ADDR_W-1:0] pool_addr;
  logic          [        ENTRY_W-1:0] pool_wdata;
  logic          [        ENTRY_W-1:0] pool_rdata;
  logic                                op_complete;
  logic          [CHANNEL_INDEX_W-1:0] op_complete_channel;

  // Queue scan and engine
  logic          [CHANNEL_INDEX_W-1:0] scan_q;
  logic                                engine_start;
  logic                                engine_abort;
  logic                                engine_busy;
  logic                                engine_done;
  channel_t                            engine_channel;
  logic          [CHANNEL_INDEX_W-1:0] engine_index;
  logic          [    POOL_ADDR_W-1:0] start_base;
  sample_time_t                        start_time;
  logic                                engine_pool_read;
  logic          [    POOL_ADDR_W-1:0] engine_pool_addr;
  logic                                code_start;
  logic                                code_stop;
  logic                                code_bit_valid;
  logic                                code_bit_value;
  logic                                code_bit_take;

  // Channels at or above NUM_CHANNELS are screened out by a range compare, so
  // the high channel bits are unused in the small build.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CHANNEL_INDEX_W-1:0] channel_index(channel_t channel);
    return CHANNEL_INDEX_W'(channel);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Job port
  logic job_ready_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) job_ready_q <= 1'b0;
    else job_ready_q <= 1'b1;
  end

  assign sync_mgr_job_ready = job_ready_q;
  assign job_accept = mgr_sync_job_valid && sync_mgr_job_ready;
  assign job_in_range = (mgr_sync_job.channel < channel_t'(NUM_CHANNELS));
  assign job_index = channel_index(mgr_sync_job.channel);
  assign job_is_long = (mgr_sync_job.sec_len > SEC_LEN_W'(REGION_ENTRIES));
  assign job_blocked = !mgr_sync_job.cancel && job_is_long && long_busy_q
      && (long_channel_q != mgr_sync_job.channel);
  assign job_write = job_accept && job_in_range && !job_blocked;
  assign sync_mgr_long_busy = long_busy_q;

  // Prompt lookup
  assign prompt_index = channel_index(prompt_s0.channel);
  assign hit_entry = job_entry_q[prompt_index];
  assign hit_period = job_period_q[prompt_index];
  // Until its first prompt is counted a job takes only prompts of its own
  // generation. Ns is at least 2, so entry 0 of period 0 means nothing counted.
  assign hit_waiting = (hit_entry == '0) && (hit_period == '0);
  assign prompt_hit = prompt_valid_s0 && (prompt_s0.channel < channel_t'(NUM_CHANNELS))
      && (job_state_q[prompt_index] == JOB_ACCUM) && (job_task_q[prompt_index] == prompt_s0.task_id)
      && (!hit_waiting || (job_generation_q[prompt_index] == prompt_s0.generation));
  assign hit_last_entry = (hit_entry == job_len_q[prompt_index] - SEC_LEN_W'(1));
  assign hit_last = hit_last_entry && (hit_period == job_k_q[prompt_index] - 3'd1);
  assign hit_first_prompt = prompt_hit && hit_waiting;

  // Scaling: prompt >>> 8 saturated to 16 bits
  logic signed [ACC_W-1:0] shifted;
  assign shifted = prompt_s0.prompt_i >>> PROMPT_SHIFT;

  always_comb begin
    if (shifted > 32'sd32767) scaled = 16'sh7fff;
    else if (shifted < -32'sd32768) scaled = 16'sh8000;
    else scaled = shifted[SCALED_W-1:0];
  end

  always_comb begin
    hit_op.channel = prompt_index;
    hit_op.value = scaled;
    hit_op.first = (hit_period == '0);
    hit_op.addr = job_long_q[prompt_index] ? LONG_BASE + POOL_ADDR_W'(hit_entry)
        : POOL_ADDR_W'({prompt_index, hit_entry[6:0]});
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      prompt_valid_s0 <= 1'b0;
      op_valid_s1     <= 1'b0;
    end else begin
      prompt_valid_s0 <= corr_sync_prompt_valid;
      op_valid_s1     <= prompt_hit;
    end
  end

  always_ff @(posedge core_clk) begin
    if (corr_sync_prompt_valid) prompt_s0 <= corr_sync_prompt;
    if (prompt_hit) op_s1 <= hit_op;
  end

  // Job table
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        job_state_q[channel]  <= JOB_IDLE;
        job_task_q[channel]   <= '0;
        job_len_q[channel]    <= '0;
        job_slot_q[channel]   <= '0;
        job_k_q[channel]      <= '0;
        job_long_q[channel]   <= 1'b0;
        job_entry_q[channel]  <= '0;
        job_period_q[channel] <= '0;
      end
    end else begin
      // Prompt advances its job
      if (prompt_hit) begin
        job_entry_q[prompt_index] <= hit_last_entry ? '0 : hit_entry + SEC_LEN_W'(1);
        if (hit_last_entry) job_period_q[prompt_index] <= hit_period + 3'd1;
        if (hit_last) job_state_q[prompt_index] <= JOB_QUEUED;
      end

      // Queue to engine and back
      if (engine_start) job_state_q[scan_q] <= JOB_CORR;
      if (engine_done) job_state_q[engine_index] <= JOB_IDLE;

      // A job write overrides everything else for its channel
      if (job_write) begin
        if (mgr_sync_job.cancel) begin
          job_state_q[job_index] <= JOB_IDLE;
        end else begin
          job_state_q[job_index]  <= JOB_ACCUM;
          job_task_q[job_index]   <= mgr_sync_job.task_id;
          job_len_q[job_index]    <= mgr_sync_job.sec_len;
          job_slot_q[job_index]   <= mgr_sync_job.sec_slot;
          job_k_q[job_index]      <= mgr_sync_job.k_periods;
          job_long_q[job_index]   <= job_is_long;
          job_entry_q[job_index]  <= '0;
          job_period_q[job_index] <= '0;
        end
      end
    end
  end

  // Start generation, read only while the job accumulates
  always_ff @(posedge core_clk) begin
    if (job_write && !mgr_sync_job.cancel) begin
      job_generation_q[job_index] <= mgr_sync_job.generation;
    end
  end

  // Spare regions
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      long_busy_q    <= 1'b0;
      long_channel_q <= '0;
    end else begin
      if (engine_done && long_busy_q && (engine_channel == long_channel_q)) long_busy_q <= 1'b0;
      if (job_write && (mgr_sync_job.channel == long_channel_q)) long_busy_q <= 1'b0;
      if (job_write && !mgr_sync_job.cancel && job_is_long) begin
        long_busy_q    <= 1'b1;
        long_channel_q <= mgr_sync_job.channel;
      end
    end
  end

  // Pool write FIFO
  assign fifo_push  = op_valid_s1;
  assign fifo_full  = (fifo_level_q == FIFO_LEVEL_W'(FIFO_DEPTH));
  assign fifo_empty = (fifo_level_q == '0);
  assign fifo_head  = fifo_q[fifo_read_q];
  assign fifo_pop   = (op_state_q == OP_IDLE) && !fifo_empty;

  function automatic logic [FIFO_PTR_W-1:0] fifo_next(logic [FIFO_PTR_W-1:0] pointer);
    return (pointer == FIFO_PTR_W'(FIFO_DEPTH - 1)) ? '0 : pointer + FIFO_PTR_W'(1);
  endfunction

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fifo_write_q <= '0;
      fifo_read_q  <= '0;
      fifo_level_q <= '0;
    end else begin
      if (fifo_push && !fifo_full) fifo_write_q <= fifo_next(fifo_write_q);
      if (fifo_pop) fifo_read_q <= fifo_next(fifo_read_q);
      fifo_level_q <= fifo_level_q + FIFO_LEVEL_W'(fifo_push && !fifo_full) - FIFO_LEVEL_W'(fifo_pop);
    end
  end

  always_ff @(posedge core_clk) begin
    if (fifo_push && !fifo_full) fifo_q[fifo_write_q] <= op_s1;
  end

  // Accumulation owns the pool port whenever it has work
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      op_state_q <= OP_IDLE;
      op_channel_q <= '0;
      op_addr_q <= '0;
      op_value_q <= '0;
      op_sum_q <= '0;
    end else begin
      case (op_state_q)
        OP_IDLE: begin
          if (fifo_pop && !fifo_head.first) begin
            op_state_q <= OP_ADD;
            op_channel_q <= fifo_head.channel;
            op_addr_q <= fifo_head.addr;
            op_value_q <= fifo_head.value;
          end
        end
        OP_ADD: begin
          op_state_q <= OP_WRITE;
          op_sum_q   <= $signed(pool_rdata) + ENTRY_W'(op_value_q);
        end
        default: op_state_q <= OP_IDLE;
      endcase
    end
  end

  assign op_port = fifo_pop || (op_state_q == OP_WRITE);

  // A pool write lands either at the pop (first period) or in OP_WRITE
  assign op_complete = (op_state_q == OP_WRITE) || (fifo_pop && fifo_head.first);
  assign op_complete_channel = (op_state_q == OP_WRITE) ? op_channel_q : fifo_head.channel;

  // Pool writes in flight per channel, counted from the lookup to the write,
  // so a job is correlated only after its last prompt has landed. Writes of a
  // cancelled job still count down.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) job_pending_q[channel] <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        job_pending_q[channel] <= job_pending_q[channel]
            + (FIFO_LEVEL_W + 1)'(prompt_hit && (prompt_index == CHANNEL_INDEX_W'(channel)))
            - (FIFO_LEVEL_W + 1)'(op_complete && (op_complete_channel == CHANNEL_INDEX_W'(channel)));
      end
    end
  end

  always_comb begin
    pool_en    = 1'b0;
    pool_we    = 1'b0;
    pool_addr  = engine_pool_addr;
    pool_wdata = ENTRY_W'(fifo_head.value);
    if (op_state_q == OP_WRITE) begin
      pool_en    = 1'b1;
      pool_we    = 1'b1;
      pool_addr  = op_addr_q;
      pool_wdata = op_sum_q;
    end else if (fifo_pop) begin
      pool_en   = 1'b1;
      pool_we   = fifo_head.first;
      pool_addr = fifo_head.addr;
    end else if (engine_pool_read) begin
      pool_en = 1'b1;
    end
  end

  ppy_ram_1p #(
      .DEPTH(POOL_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_pool (
      .clk  (core_clk),
      .en   (pool_en),
      .we   (pool_we),
      .addr (pool_addr),
      .wdata(pool_wdata),
      .rdata(pool_rdata)
  );

  // Epoch time of each job's first prompt
  ppy_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(TIME_W)
  ) u_start_time (
      .clk       (core_clk),
      .write_en  (hit_first_prompt),
      .write_addr(prompt_index),
      .write_data(prompt_s0.epoch_time),
      .read_en   (engine_start),
      .read_addr (scan_q),
      .read_data (start_time)
  );

  // Queue scan, one channel a clock in round robin
  assign engine_index = channel_index(engine_channel);
  assign engine_start = !engine_busy && (job_state_q[scan_q] == JOB_QUEUED)
      && (job_pending_q[scan_q] == '0)
      && !(job_write && (job_index == scan_q));
  assign engine_abort = engine_busy && job_write && (mgr_sync_job.channel == engine_channel);
  assign start_base = job_long_q[scan_q] ? LONG_BASE : POOL_ADDR_W'({scan_q, 7'd0});

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      scan_q <= '0;
    end else if (!engine_busy) begin
      scan_q <= (scan_q == CHANNEL_INDEX_W'(NUM_CHANNELS - 1)) ? '0 : scan_q + CHANNEL_INDEX_W'(1);
    end
  end

  ppy_sec_sync_engine #(
      .POOL_ADDR_W(POOL_ADDR_W)
  ) u_engine (
      .core_clk              (core_clk),
      .core_rst_n            (core_rst_n),
      .start                 (engine_start),
      .start_channel         (channel_t'(scan_q)),
      .start_task            (job_task_q[scan_q]),
      .start_len             (job_len_q[scan_q]),
      .start_base            (start_base),
      .start_time            (start_time),
      .abort                 (engine_abort),
      .busy                  (engine_busy),
      .done                  (engine_done),
      .job_channel           (engine_channel),
      .code_start            (code_start),
      .code_stop             (code_stop),
      .code_bit_valid        (code_bit_valid),
      .code_bit_value        (code_bit_value),
      .code_bit_take         (code_bit_take),
      .pool_free             (!op_port),
      .pool_read             (engine_pool_read),
      .pool_read_addr        (engine_pool_addr),
      .pool_read_data        (pool_rdata),
      .sync_mgr_result_valid (sync_mgr_result_valid),
      .mgr_sync_result_ready (mgr_sync_result_ready),
      .sync_mgr_result       (sync_mgr_result),
      .sync_host_record_valid(sync_host_record_valid),
      .host_sync_record_ready(host_sync_record_ready),
      .sync_host_record      (sync_host_record)
  );

  ppy_sec_sync_code u_code (
      .core_clk                 (core_clk),
      .core_rst_n               (core_rst_n),
      .start                    (code_start),
      .stop                     (code_stop),
      .start_slot               (job_slot_q[scan_q]),
      .start_len                (job_len_q[scan_q]),
      .bit_valid                (code_bit_valid),
      .bit_value                (code_bit_value),
      .bit_take                 (code_bit_take),
      .sync_code_read_valid     (sync_code_read_valid),
      .code_sync_read_ready     (code_sync_read_ready),
      .sync_code_read_addr      (sync_code_read_addr),
      .code_sync_read_data_valid(code_sync_read_data_valid),
      .code_sync_read_data      (code_sync_read_data)
  );

endmodule
