// Correlation engine of the secondary sync unit
//
// Computes R(delta) for one job in passes of 16 delays. A pass shifts 16 code
// bits into a window, then reads one pool entry and one code bit per clock
// and adds or subtracts the entry in 16 accumulators. The accumulators then
// shift out one a clock into a peak tracker while the next pass fills its
// window, and the result waits in the output registers until both the manager
// and the host have taken it.
module ppy_sec_sync_engine
  import ppy_pkg::*;
#(
    parameter  int POOL_ADDR_W = 13,
    localparam int ENTRY_W     = 19
) (
    input logic core_clk,
    input logic core_rst_n,

    // Job from the queue
    input  logic                           start,
    input  channel_t                       start_channel,
    input  task_t                          start_task,
    input  logic         [  SEC_LEN_W-1:0] start_len,
    input  logic         [POOL_ADDR_W-1:0] start_base,
    input  sample_time_t                   start_time,
    input  logic                           abort,
    output logic                           busy,
    output logic                           done,
    output channel_t                       job_channel,

    // Code bits
    output logic code_start,
    output logic code_stop,
    input  logic code_bit_valid,
    input  logic code_bit_value,
    output logic code_bit_take,

    // Pool reads, granted when the accumulation leaves the port free
    input  logic                   pool_free,
    output logic                   pool_read,
    output logic [POOL_ADDR_W-1:0] pool_read_addr,
    input  logic [    ENTRY_W-1:0] pool_read_data,

    // Results
    output logic         sync_mgr_result_valid,
    input  logic         mgr_sync_result_ready,
    output sync_result_t sync_mgr_result,
    output logic         sync_host_record_valid,
    input  logic         host_sync_record_ready,
    output record_t      sync_host_record
);

  localparam int LANES = 16;
  localparam int CORR_W = 30;
  localparam int LANE_COUNT_W = 5;

  typedef enum logic [1:0] {
    ENGINE_IDLE,
    ENGINE_RUN,
    ENGINE_FINISH
  } engine_state_e;

  engine_state_e                    state_q;
  channel_t                         channel_q;
  task_t                            task_q;
  sample_time_t                     time_q;
  logic                             time_load_q;
  logic          [   SEC_LEN_W-1:0] len_q;
  logic          [ POOL_ADDR_W-1:0] base_q;
  logic          [   SEC_LEN_W-1:0] pass_start_q;
  logic          [   SEC_LEN_W-1:0] entry_q;
  logic          [LANE_COUNT_W-1:0] fill_count_q;
  logic                             macs_done_q;
  logic                             last_pass_q;
  logic          [       LANES-1:0] window_q;

  // MAC pipeline
  logic                             read_valid_q;
  logic          [       LANES-1:0] read_window_q;
  logic                             add_valid_q;
  logic          [       LANES-1:0] add_window_q;
  logic signed   [     ENTRY_W-1:0] add_entry_q;
  logic signed   [      CORR_W-1:0] lanes_q          [LANES];

  // Drain and peak tracker
  logic                             drain_active_q;
  logic          [LANE_COUNT_W-1:0] drain_count_q;
  logic          [   SEC_LEN_W-1:0] drain_delay_q;
  logic                             eval_valid_q;
  logic          [      CORR_W-1:0] eval_magnitude_q;
  logic                             eval_negative_q;
  logic          [   SEC_LEN_W-1:0] eval_delay_q;
  logic          [      CORR_W-1:0] peak_q;
  logic          [      CORR_W-1:0] second_q;
  logic          [   SEC_LEN_W-1:0] peak_delay_q;
  logic                             peak_negative_q;

  logic                             running;
  logic                             fill_step;
  logic                             mac_step;
  logic                             last_mac;
  logic                             pipe_empty;
  logic                             drain_start;
  logic                             outputs_free;
  logic                             finish_ready;
  logic signed   [      CORR_W-1:0] drain_value;
  logic          [   SEC_LEN_W-1:0] next_pass_start;

  assign running = (state_q == ENGINE_RUN);
  assign busy = (state_q != ENGINE_IDLE);
  assign job_channel = channel_q;

  // Step conditions
  assign fill_step = running && (fill_count_q != LANE_COUNT_W'(LANES)) && code_bit_valid;
  assign mac_step = running && (fill_count_q == LANE_COUNT_W'(LANES)) && !macs_done_q
      && !drain_active_q && code_bit_valid && pool_free;
  assign last_mac = mac_step && (entry_q == len_q - SEC_LEN_W'(1));
  assign pipe_empty = !read_valid_q && !add_valid_q;
  assign drain_start = running && macs_done_q && pipe_empty && !drain_active_q;

  assign code_bit_take = fill_step || mac_step;
  assign code_start = start;
  assign code_stop = abort || (last_mac && last_pass_q);

  assign pool_read = mac_step;
  assign pool_read_addr = base_q + POOL_ADDR_W'(entry_q);

  assign next_pass_start = pass_start_q + SEC_LEN_W'(LANES);
  assign drain_value = lanes_q[0];

  assign outputs_free = !sync_mgr_result_valid && !sync_host_record_valid;
  assign finish_ready = (state_q == ENGINE_FINISH) && !drain_active_q && !eval_valid_q
      && outputs_free && !abort;
  assign done = finish_ready;

  // Control
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q        <= ENGINE_IDLE;
      channel_q      <= '0;
      task_q         <= '0;
      time_q         <= '0;
      time_load_q    <= 1'b0;
      len_q          <= '0;
      base_q         <= '0;
      pass_start_q   <= '0;
      entry_q        <= '0;
      fill_count_q   <= '0;
      macs_done_q    <= 1'b0;
      last_pass_q    <= 1'b0;
      window_q       <= '0;
      read_valid_q   <= 1'b0;
      add_valid_q    <= 1'b0;
      drain_active_q <= 1'b0;
      drain_count_q  <= '0;
      drain_delay_q  <= '0;
      eval_valid_q   <= 1'b0;
    end else begin
      read_valid_q <= mac_step && !abort;
      add_valid_q  <= read_valid_q && !abort;
      eval_valid_q <= drain_active_q && (drain_delay_q < len_q) && !abort;

      // Window and entry
      if (fill_step || mac_step) window_q <= {code_bit_value, window_q[LANES-1:1]};
      if (fill_step) fill_count_q <= fill_count_q + LANE_COUNT_W'(1);
      if (mac_step) entry_q <= entry_q + SEC_LEN_W'(1);
      if (last_mac) macs_done_q <= 1'b1;

      // Pass end: drain this pass while the next one fills
      if (drain_start) begin
        drain_active_q <= 1'b1;
        drain_count_q  <= '0;
        drain_delay_q  <= pass_start_q;
        macs_done_q    <= 1'b0;
        entry_q        <= '0;
        pass_start_q   <= next_pass_start;
        last_pass_q    <= (next_pass_start + SEC_LEN_W'(LANES)) >= len_q;
        if (last_pass_q) state_q <= ENGINE_FINISH;
        else fill_count_q <= '0;
      end else if (drain_active_q) begin
        drain_count_q <= drain_count_q + LANE_COUNT_W'(1);
        drain_delay_q <= drain_delay_q + SEC_LEN_W'(1);
        if (drain_count_q == LANE_COUNT_W'(LANES - 1)) drain_active_q <= 1'b0;
      end

      // Start, finish and abort
      if (start) begin
        state_q      <= ENGINE_RUN;
        channel_q    <= start_channel;
        task_q       <= start_task;
        len_q        <= start_len;
        base_q       <= start_base;
        pass_start_q <= '0;
        entry_q      <= '0;
        fill_count_q <= '0;
        macs_done_q  <= 1'b0;
        last_pass_q  <= start_len <= SEC_LEN_W'(LANES);
      end else if (abort) begin
        state_q        <= ENGINE_IDLE;
        drain_active_q <= 1'b0;
        macs_done_q    <= 1'b0;
      end else if (finish_ready) begin
        state_q <= ENGINE_IDLE;
      end

      // The epoch time comes from a RAM read made in the start clock
      time_load_q <= start;
      if (time_load_q) time_q <= start_time;
    end
  end

  // Lanes
  always_ff @(posedge core_clk) begin
    if (start) begin
      for (int lane = 0; lane < LANES; lane++) lanes_q[lane] <= '0;
    end else if (add_valid_q) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lanes_q[lane] <= add_window_q[lane] ? lanes_q[lane] - CORR_W'(add_entry_q)
                                            : lanes_q[lane] + CORR_W'(add_entry_q);
      end
    end else if (drain_active_q) begin
      for (int lane = 0; lane < LANES - 1; lane++) lanes_q[lane] <= lanes_q[lane+1];
      lanes_q[LANES-1] <= '0;
    end
  end

  // Data pipeline
  always_ff @(posedge core_clk) begin
    if (mac_step) read_window_q <= window_q;
    if (read_valid_q) begin
      add_window_q <= read_window_q;
      add_entry_q  <= pool_read_data;
    end
    if (drain_active_q) begin
      eval_magnitude_q <= drain_value[CORR_W-1] ? CORR_W'(-drain_value) : CORR_W'(drain_value);
      eval_negative_q  <= drain_value[CORR_W-1];
      eval_delay_q     <= drain_delay_q;
    end
  end

  // Peak tracker
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      peak_q          <= '0;
      second_q        <= '0;
      peak_delay_q    <= '0;
      peak_negative_q <= 1'b0;
    end else if (start) begin
      peak_q          <= '0;
      second_q        <= '0;
      peak_delay_q    <= '0;
      peak_negative_q <= 1'b0;
    end else if (eval_valid_q) begin
      if (eval_magnitude_q > peak_q) begin
        peak_q          <= eval_magnitude_q;
        second_q        <= peak_q;
        peak_delay_q    <= eval_delay_q;
        peak_negative_q <= eval_negative_q;
      end else if (eval_magnitude_q > second_q) begin
        second_q <= eval_magnitude_q;
      end
    end
  end

  // Outputs
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sync_mgr_result_valid  <= 1'b0;
      sync_host_record_valid <= 1'b0;
      sync_mgr_result        <= '0;
      sync_host_record       <= '0;
    end else begin
      if (sync_mgr_result_valid && mgr_sync_result_ready) sync_mgr_result_valid <= 1'b0;
      if (sync_host_record_valid && host_sync_record_ready) sync_host_record_valid <= 1'b0;

      if (done) begin
        sync_mgr_result_valid             <= 1'b1;
        sync_host_record_valid            <= 1'b1;
        sync_mgr_result.channel           <= channel_q;
        sync_mgr_result.task_id           <= task_q;
        sync_mgr_result.delay             <= peak_delay_q;
        sync_mgr_result.polarity          <= peak_negative_q;
        sync_mgr_result.peak              <= 32'(peak_q);
        sync_mgr_result.second_peak       <= 32'(second_q);

        sync_host_record                  <= '0;
        sync_host_record.rtype            <= REC_SYNC;
        sync_host_record.channel          <= 8'(channel_q);
        sync_host_record.sample_time      <= time_q;
        sync_host_record.payload[10:0]    <= peak_delay_q;
        sync_host_record.payload[16]      <= peak_negative_q;
        sync_host_record.payload[31:24]   <= task_q;
        sync_host_record.payload[95:64]   <= 32'(peak_q);
        sync_host_record.payload[159:128] <= 32'(second_q);
      end
    end
  end

endmodule
