// Loops unit: carrier and code loop updates from correlator dumps
//
// Dumps queue in a RAM FIFO that holds one block's worth, so the correlator
// is never refused. Each dump is read with its channel's filter state, sent
// to the host as a DUMP record and run through the loop engine, which returns
// the NCO update, the new state and an UPDATE record. A truncated dump runs
// with its discriminators held at zero.
module ppy_loops
  import ppy_pkg::*;
  import ppy_loops_pkg::*;
#(
    parameter int NUM_CHANNELS = 48
) (
    input logic core_clk,
    input logic core_rst_n,

    input logic host_loops_update_records,

    input  logic  corr_loops_dump_valid,
    output logic  loops_corr_dump_ready,
    input  dump_t corr_loops_dump,

    output logic        loops_mgr_update_valid,
    input  logic        mgr_loops_update_ready,
    output nco_update_t loops_mgr_update,

    output logic    loops_host_record_valid,
    input  logic    host_loops_record_ready,
    output record_t loops_host_record
);

  localparam int DUMP_W = $bits(dump_t);
  localparam int STATE_W = $bits(loop_state_t);
  localparam int SLOT_W = $clog2(NUM_CHANNELS);
  localparam int RECORD_DEPTH = 2;
  localparam int UPDATE_DEPTH = 2;
  localparam int LEVEL_W = $clog2(RECORD_DEPTH + 1);

  typedef enum logic [2:0] {
    S_IDLE,
    S_DUMP,
    S_STATE,
    S_START,
    S_RUN
  } control_e;

  // Dump FIFO
  logic               dump_push;
  logic               dump_pop;
  logic  [SLOT_W-1:0] dump_write_ptr;
  logic  [SLOT_W-1:0] dump_read_ptr;
  logic  [  SLOT_W:0] dump_level;
  dump_t              fifo_read_data;

  function automatic logic [SLOT_W-1:0] next_slot(logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(NUM_CHANNELS - 1)) ? '0 : slot + SLOT_W'(1);
  endfunction

  assign loops_corr_dump_ready = core_rst_n && (dump_level != (SLOT_W + 1)'(NUM_CHANNELS));
  assign dump_push = corr_loops_dump_valid && loops_corr_dump_ready;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      dump_write_ptr <= '0;
      dump_read_ptr  <= '0;
      dump_level     <= '0;
    end else begin
      if (dump_push) dump_write_ptr <= next_slot(dump_write_ptr);
      if (dump_pop) dump_read_ptr <= next_slot(dump_read_ptr);
      dump_level <= dump_level + (SLOT_W + 1)'(dump_push) - (SLOT_W + 1)'(dump_pop);
    end
  end

  ppy_ram_1r1w #(
      .DEPTH       (NUM_CHANNELS),
      .WIDTH       (DUMP_W),
      .SMALL_MACROS(1'b1)
  ) u_dump_fifo (
      .clk       (core_clk),
      .write_en  (dump_push),
      .write_addr(dump_write_ptr),
      .write_data(corr_loops_dump),
      .read_en   (dump_pop),
      .read_addr (dump_read_ptr),
      .read_data (fifo_read_data)
  );

  // Control
  control_e               control;
  dump_t                  dump_q;
  logic     [ SLOT_W-1:0] dump_slot_q;
  logic                   outputs_free;
  logic     [LEVEL_W-1:0] record_level;
  logic     [LEVEL_W-1:0] update_level;
  logic                   engine_idle;
  logic                   engine_start;
  logic                   engine_done;
  logic                   finish;

  assign outputs_free = (record_level <= LEVEL_W'(RECORD_DEPTH - 2)) &&
                        (update_level <= LEVEL_W'(UPDATE_DEPTH - 1));
  assign dump_pop = (control == S_IDLE) && (dump_level != '0) && outputs_free;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      control <= S_IDLE;
    end else begin
      unique case (control)
        S_IDLE:  if (dump_pop) control <= S_DUMP;
        S_DUMP:  control <= S_STATE;
        S_STATE: control <= S_START;
        S_START: control <= S_RUN;
        S_RUN:   if (engine_done) control <= S_IDLE;
        default: control <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge core_clk) begin
    if (dump_pop) dump_slot_q <= dump_read_ptr;
    if (control == S_DUMP) dump_q <= fifo_read_data;
  end

  assign engine_start = (control == S_START);
  assign finish = engine_done;

  // Channel state
  logic        [NUM_CHANNELS-1:0] state_valid;
  loop_state_t                    state_read;
  loop_state_t                    state_q;
  loop_state_t                    state_seed;
  loop_state_t                    done_state;
  logic                           reseed;
  logic                           fll_enable_q;
  logic                           same_interval_q;
  logic        [            20:0] spacing_product_q;
  logic                           reseed_q;
  logic        [     EPOCH_W-1:0] elapsed_q;
  logic        [     EPOCH_W-1:0] shortfall_q;
  logic        [       EPOCH_W:0] shortfall;

  // The state sits in macros at every size, because at a few channels its
  // flops and read multiplexer cost more than the tiles.
  ppy_ram_1r1w #(
      .DEPTH       (NUM_CHANNELS),
      .WIDTH       (STATE_W),
      .SMALL_MACROS(1'b1)
  ) u_state (
      .clk       (core_clk),
      .write_en  (engine_done),
      .write_addr(dump_q.channel[SLOT_W-1:0]),
      .write_data(done_state),
      .read_en   (control == S_DUMP),
      .read_addr (fifo_read_data.channel[SLOT_W-1:0]),
      .read_data (state_read)
  );

  always_comb begin
    state_seed = '0;
    state_seed.freq_integrator = {dump_q.carrier_freq, 32'd0};
    state_seed.code_integrator = {dump_q.code_rate, 32'd0};
    state_seed.last_carrier = dump_q.carrier_freq;
    state_seed.task_id = dump_q.task_id;
    reseed = dump_q.flags[FLAG_FIRST_OF_TASK] || !state_valid[dump_q.channel[SLOT_W-1:0]] ||
             (state_read.task_id != dump_q.task_id);
  end

  always_ff @(posedge core_clk) begin
    if (control == S_STATE) begin
      state_q <= reseed ? state_seed : state_read;
      fll_enable_q <= !reseed && state_read.history_valid && !dump_q.flags[FLAG_FIRST_OF_GEN];
      same_interval_q <= (dump_q.next_tcoh_samples == dump_q.loop.tcoh_samples) ||
                         (dump_q.next_tcoh_samples == '0);
      spacing_product_q <= 21'(dump_q.early_spacing) * 21'(dump_q.code_rate[31:16]);
      reseed_q <= reseed;
      elapsed_q <= dump_q.epoch_time[EPOCH_W-1:0] - state_read.last_epoch;
    end
  end

  // Samples that a truncated interval fell short of a whole one, zero for
  // every other dump
  assign shortfall = (EPOCH_W + 1)'(dump_q.loop.tcoh_samples) - {1'b0, elapsed_q};

  always_ff @(posedge core_clk) begin
    if (control == S_START) begin
      if (dump_q.flags[FLAG_TRUNCATED] && !reseed_q && (elapsed_q != '0) && !shortfall[EPOCH_W] &&
          (shortfall != '0))
        shortfall_q <= shortfall[EPOCH_W-1:0];
      else shortfall_q <= '0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) state_valid <= '0;
    else if (engine_done) state_valid[dump_q.channel[SLOT_W-1:0]] <= 1'b1;
  end

  // Engine
  logic        [31:0] carrier_word;
  logic        [31:0] code_word;
  logic signed [15:0] pll_error;
  logic signed [15:0] fll_error;
  logic signed [15:0] dll_error;
  loop_state_t        engine_state;

  ppy_loop_engine u_engine (
      .clk                  (core_clk),
      .rst_n                (core_rst_n),
      .start                (engine_start),
      .idle                 (engine_idle),
      .start_prompt         (dump_q.sums[TAP_P]),
      .start_early          (dump_q.sums[TAP_E]),
      .start_late           (dump_q.sums[TAP_L]),
      .start_pll_bw         (dump_q.loop.pll_bw),
      .start_fll_bw         (dump_q.loop.fll_bw),
      .start_dll_bw         (dump_q.loop.dll_bw),
      .start_samples        (dump_q.loop.tcoh_samples),
      .start_next_samples   (dump_q.next_tcoh_samples),
      .start_spacing_product(spacing_product_q),
      .start_boc            (dump_q.modulation != MOD_BPSK),
      .start_tmboc          (dump_q.modulation == MOD_TMBOC),
      .start_shortfall      (shortfall_q),
      .start_ratio          (dump_q.carrier_ratio),
      .start_code_len       (dump_q.code_len),
      .start_wiped          (dump_q.flags[FLAG_WIPED]),
      .start_truncated      (dump_q.flags[FLAG_TRUNCATED]),
      .start_same_interval  (same_interval_q),
      .start_state          (state_q),
      .start_fll_enable     (fll_enable_q),
      .done                 (engine_done),
      .done_carrier_word    (carrier_word),
      .done_code_word       (code_word),
      .done_pll_error       (pll_error),
      .done_fll_error       (fll_error),
      .done_dll_error       (dll_error),
      .done_state           (engine_state)
  );

  always_comb begin
    done_state            = engine_state;
    done_state.task_id    = dump_q.task_id;
    done_state.last_epoch = dump_q.epoch_time[EPOCH_W-1:0];
  end

  // Records
  logic         record_push;
  record_t      record;
  block_index_t dump_block;

  assign dump_block = dump_q.epoch_time[TIME_W-1:10];

  always_comb begin
    record             = '0;
    record.channel     = 8'(dump_q.channel);
    record.generation  = dump_q.generation;
    record.sample_time = dump_q.epoch_time;
    record.flags       = dump_q.flags;
    if (control == S_STATE) begin
      record.rtype = REC_DUMP;
      record.flags[FLAG_LOOP_SKIPPED] = dump_q.flags[FLAG_TRUNCATED];
      record.payload = PAYLOAD_W'({dump_q.code_rate, dump_q.carrier_freq, dump_q.sums});
    end else begin
      record.rtype = REC_UPDATE;
      record.payload = PAYLOAD_W'({
        26'd0,
        dump_block + BLOCK_INDEX_W'(1),
        32'd0,
        32'(dll_error),
        32'(fll_error),
        32'(pll_error),
        code_word,
        carrier_word
      });
    end
  end

  assign record_push = (control == S_STATE) || (engine_done && host_loops_update_records);

  ppy_loop_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(RECORD_DEPTH)
  ) u_record_fifo (
      .clk      (core_clk),
      .rst_n    (core_rst_n),
      .push     (record_push),
      .push_data(record),
      .level    (record_level),
      .out_valid(loops_host_record_valid),
      .out_ready(host_loops_record_ready),
      .out_data (loops_host_record)
  );

  // NCO updates
  nco_update_t update;

  always_comb begin
    update.code_rate    = code_word;
    update.carrier_freq = carrier_word;
    update.dump_block   = dump_block;
    update.task_id      = dump_q.task_id;
    update.channel      = dump_q.channel;
  end

  ppy_loop_fifo #(
      .WIDTH($bits(nco_update_t)),
      .DEPTH(UPDATE_DEPTH)
  ) u_update_fifo (
      .clk      (core_clk),
      .rst_n    (core_rst_n),
      .push     (engine_done),
      .push_data(update),
      .level    (update_level),
      .out_valid(loops_mgr_update_valid),
      .out_ready(mgr_loops_update_ready),
      .out_data (loops_mgr_update)
  );

endmodule
