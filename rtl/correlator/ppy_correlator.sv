// Time-multiplexed correlator for NUM_CHANNELS tracking channels
//
// Each block runs one fixed 136-clock slot per channel. The setup stage reads
// the channel's context and slot struct, the code NCO streams eight samples of
// code state a clock to the code memory, and the datapath wipes the carrier,
// applies the five taps from a replica window and accumulates them into
// coherent intervals. The slot ends by writing the channel's state back to
// the context RAM, 16 clocks into the next slot.
module ppy_correlator
  import ppy_pkg::*;
  import ppy_corr_pkg::*;
#(
    parameter int NUM_CHANNELS = 48
) (
    input logic core_clk,
    input logic core_rst_n,

    input logic        ingress_corr_block_valid,
    input block_info_t ingress_corr_block,

    output logic        corr_ingress_read_en,
    output logic        corr_ingress_read_buffer,
    output logic [ 6:0] corr_ingress_read_addr,
    input  logic [63:0] ingress_corr_read_data,

    output logic       corr_mgr_slot_read,
    output channel_t   corr_mgr_slot_channel,
    input  chan_slot_t mgr_corr_slot,

    output logic     corr_mgr_slot_busy,
    output channel_t corr_mgr_slot_busy_channel,

    output logic         corr_mgr_block_valid,
    output block_index_t corr_mgr_block,

    output logic         corr_mgr_swap_valid,
    output swap_report_t corr_mgr_swap,

    output logic        corr_code_prime_valid,
    output code_prime_t corr_code_prime,

    output logic        corr_code_group_valid,
    output logic        corr_code_group_start,
    output code_group_t corr_code_group,

    input logic       code_corr_replica_valid,
    input logic [7:0] code_corr_replica,

    output logic  corr_loops_dump_valid,
    input  logic  loops_corr_dump_ready,
    output dump_t corr_loops_dump,

    output logic          corr_sync_prompt_valid,
    output epoch_prompt_t corr_sync_prompt,

    output logic    corr_host_record_valid,
    input  logic    host_corr_record_ready,
    output record_t corr_host_record,

    output logic        corr_host_block_done,
    output logic [13:0] corr_host_block_clocks
);

  localparam int CTX_ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam logic [GROUP_INDEX_W-1:0] LAST_DATA_GROUP = GROUP_INDEX_W'(DATA_GROUPS - 1);

  slot_setup_t                   params;

  // Schedule
  logic                          block_active;
  block_info_t                   block_current;
  logic                          slot_valid;
  logic        [SLOT_TIME_W-1:0] slot_time;
  channel_t                      slot_channel;
  logic                          slot_first;
  logic                          slot_busy;
  logic                          writeback_valid;

  ppy_corr_schedule #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_schedule (
      .core_clk                (core_clk),
      .core_rst_n              (core_rst_n),
      .ingress_corr_block_valid(ingress_corr_block_valid),
      .ingress_corr_block      (ingress_corr_block),
      .writeback_valid         (writeback_valid),
      .writeback_channel       (params.channel),
      .block_active            (block_active),
      .block_current           (block_current),
      .corr_mgr_block_valid    (corr_mgr_block_valid),
      .corr_mgr_block          (corr_mgr_block),
      .slot_valid              (slot_valid),
      .slot_time               (slot_time),
      .slot_channel            (slot_channel),
      .slot_first              (slot_first),
      .slot_busy               (slot_busy),
      .corr_host_block_done    (corr_host_block_done),
      .corr_host_block_clocks  (corr_host_block_clocks)
  );

  // Context store. The setup reads a channel's word at slot time 1, and the
  // accumulators read it again for the sums just before the first group, so
  // the sums do not travel through the setup and datapath registers.
  logic                       sums_read;
  logic                       ctx_read_en;
  logic      [CTX_ADDR_W-1:0] ctx_read_addr;
  corr_ctx_t                  ctx_read_data;
  logic                       ctx_write_en;
  corr_ctx_t                  ctx_write_data;

  ppy_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(corr_ctx_t))
  ) u_context (
      .clk       (core_clk),
      .write_en  (ctx_write_en),
      .write_addr(CTX_ADDR_W'(params.channel)),
      .write_data(ctx_write_data),
      .read_en   (ctx_read_en || sums_read),
      .read_addr (ctx_read_addr),
      .read_data (ctx_read_data)
  );

  // Setup
  slot_setup_t setup;
  logic        latch_emit;

  ppy_corr_setup #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CTX_ADDR_W  (CTX_ADDR_W)
  ) u_setup (
      .core_clk                  (core_clk),
      .core_rst_n                (core_rst_n),
      .slot_valid                (slot_valid),
      .slot_time                 (slot_time),
      .slot_channel              (slot_channel),
      .slot_first                (slot_first),
      .slot_busy                 (slot_busy),
      .block_index               (block_current.index),
      .block_gap                 (block_current.gap),
      .corr_mgr_slot_read        (corr_mgr_slot_read),
      .corr_mgr_slot_channel     (corr_mgr_slot_channel),
      .mgr_corr_slot             (mgr_corr_slot),
      .corr_mgr_slot_busy        (corr_mgr_slot_busy),
      .corr_mgr_slot_busy_channel(corr_mgr_slot_busy_channel),
      .ctx_read_en               (ctx_read_en),
      .ctx_read_addr             (ctx_read_addr),
      .ctx_read_data             (ctx_read_data),
      .corr_code_prime_valid     (corr_code_prime_valid),
      .corr_code_prime           (corr_code_prime),
      .corr_mgr_swap_valid       (corr_mgr_swap_valid),
      .corr_mgr_swap             (corr_mgr_swap),
      .corr_host_record_valid    (corr_host_record_valid),
      .host_corr_record_ready    (host_corr_record_ready),
      .corr_host_record          (corr_host_record),
      .latch_emit                (latch_emit),
      .setup                     (setup)
  );

  // Code NCO
  logic                             code_load;
  logic      [SAMPLES_PER_WORD-1:0] group_epochs;
  code_end_t                        code_end;

  assign code_load = slot_valid && slot_time == SLOT_TIME_W'(CODE_LOAD_CLOCK);

  ppy_corr_code_nco u_code_nco (
      .core_clk             (core_clk),
      .core_rst_n           (core_rst_n),
      .load                 (code_load),
      .setup                (setup),
      .swap_confirmed       (params.swap),
      .corr_code_group_valid(corr_code_group_valid),
      .corr_code_group_start(corr_code_group_start),
      .corr_code_group      (corr_code_group),
      .group_epochs         (group_epochs),
      .end_state            (code_end)
  );

  // Datapath parameters, held from the first data group to the writeback
  always_ff @(posedge core_clk) begin
    if (slot_valid && slot_time == SLOT_TIME_W'(PARAM_LOAD_CLOCK)) params <= setup;
  end

  // Datapath stage strobes: read, wipe and select, sign, tree, accumulate
  logic                     fetch_valid;
  logic                     fetch_run;
  logic [GROUP_INDEX_W-1:0] fetch_group;
  logic                     read_valid;
  logic [GROUP_INDEX_W-1:0] read_group;
  logic                     select_valid;
  logic [GROUP_INDEX_W-1:0] select_group;
  logic                     sign_valid;
  logic                     tree_valid;
  logic [GROUP_INDEX_W-1:0] tree_group;
  logic [GROUP_INDEX_W-1:0] sign_group;
  logic                     accum_valid;
  logic [GROUP_INDEX_W-1:0] accum_group;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fetch_valid <= 1'b0;
      fetch_run <= 1'b0;
      fetch_group <= '0;
      read_valid <= 1'b0;
      read_group <= '0;
      select_valid <= 1'b0;
      select_group <= '0;
      sign_valid <= 1'b0;
      sign_group <= '0;
      tree_valid <= 1'b0;
      tree_group <= '0;
      accum_valid <= 1'b0;
      accum_group <= '0;
    end else begin
      if (slot_valid && slot_time == SLOT_TIME_W'(FETCH_START_CLOCK)) begin
        fetch_valid <= 1'b1;
        fetch_run   <= setup.run;
        fetch_group <= '0;
      end else if (fetch_valid) begin
        if (fetch_group == LAST_DATA_GROUP) begin
          fetch_valid <= 1'b0;
          fetch_run   <= 1'b0;
        end
        fetch_group <= fetch_group + 1'b1;
      end
      read_valid   <= fetch_valid;
      read_group   <= fetch_group;
      select_valid <= read_valid;
      select_group <= read_group;
      sign_valid   <= select_valid;
      sign_group   <= select_group;
      tree_valid   <= sign_valid;
      tree_group   <= sign_group;
      accum_valid  <= tree_valid;
      accum_group  <= tree_group;
    end
  end

  // The wipe, its table index and the tap sums run on a gated clock while any
  // group is in flight. At 8 channels that is about a tenth of the block.
  logic datapath_enable;

  assign datapath_enable = fetch_valid || read_valid || select_valid || sign_valid ||
                           tree_valid || accum_valid;

  // Buffer words are fetched a clock ahead of the read stage, because the
  // ingress registers each word before it leaves.
  assign corr_ingress_read_en = fetch_run;
  assign corr_ingress_read_buffer = block_current.buffer;
  assign corr_ingress_read_addr = fetch_group[BLOCK_WORD_ADDR_W-1:0];

  // Carrier NCO and wipe
  logic [SAMPLES_PER_WORD-1:0][TABLE_INDEX_W-1:0] phase_index;
  logic [PHASE_W-1:0] end_phase;
  logic [CYCLE_W-1:0] end_cycles;
  logic signed [SAMPLES_PER_WORD-1:0][WIPED_W-1:0] wiped_i;
  logic signed [SAMPLES_PER_WORD-1:0][WIPED_W-1:0] wiped_q;
  logic [SAMPLES_PER_WORD-1:0] negate_i;
  logic [SAMPLES_PER_WORD-1:0] negate_q;

  ppy_corr_carrier_nco u_carrier_nco (
      .core_clk    (core_clk),
      .core_rst_n  (core_rst_n),
      .load        (slot_valid && slot_time == SLOT_TIME_W'(CARRIER_LOAD_CLOCK)),
      .index_enable(datapath_enable),
      .setup       (setup),
      .phase_index (phase_index),
      .end_phase   (end_phase),
      .end_cycles  (end_cycles)
  );

  ppy_corr_wipe u_wipe (
      .core_clk   (core_clk),
      .enable     (datapath_enable),
      .sample_word(ingress_corr_read_data),
      .phase_index(phase_index),
      .wiped_i    (wiped_i),
      .wiped_q    (wiped_q),
      .negate_i   (negate_i),
      .negate_q   (negate_q)
  );

  // Replica window and taps. Spacings change at the swap epoch sample.
  logic [   GROUP_INDEX_W-1:0]                       swap_group;
  logic [     GROUP_POS_W-1:0]                       swap_position;
  logic [SAMPLES_PER_WORD-1:0]                       new_spacing;
  logic [        NUM_TAPS-1:0][SAMPLES_PER_WORD-1:0] tap_bits;
  logic [       HISTORY_W-1:0]                       history_end;

  assign swap_group = GROUP_INDEX_W'(params.first_epoch_sample >> GROUP_POS_W);
  assign swap_position = params.first_epoch_sample[GROUP_POS_W-1:0];

  always_comb begin
    for (int n = 0; n < SAMPLES_PER_WORD; n++) begin
      new_spacing[n] = params.swap && (select_group > swap_group ||
          (select_group == swap_group && GROUP_POS_W'(n) >= swap_position));
    end
  end

  ppy_corr_replica u_replica (
      .core_clk         (core_clk),
      .code_corr_replica(code_corr_replica),
      .window_load      (slot_valid && slot_time == SLOT_TIME_W'(WINDOW_LOAD_CLOCK)),
      .history_in       (setup.state.history),
      .select_valid     (select_valid),
      .select_group     (select_group),
      .early_old        (params.active.early_spacing),
      .very_early_old   (params.active.very_early_spacing),
      .early_new        (params.shadow.early_spacing),
      .very_early_new   (params.shadow.very_early_spacing),
      .new_spacing      (new_spacing),
      .tap_bits         (tap_bits),
      .history_out      (history_end)
  );

  // Epoch marks follow their group from the code NCO to the accumulators
  logic [EPOCH_DELAY_TO_SIGN-1:0][SAMPLES_PER_WORD-1:0] epoch_delay;
  logic [SAMPLES_PER_WORD-1:0] sign_epochs;
  logic [SAMPLES_PER_WORD-1:0] tree_epochs;
  logic [SAMPLES_PER_WORD-1:0] accum_epochs;
  logic [SAMPLES_PER_WORD-1:0] after_epoch;

  always_ff @(posedge core_clk) begin
    epoch_delay  <= {epoch_delay[EPOCH_DELAY_TO_SIGN-2:0], group_epochs};
    tree_epochs  <= sign_epochs;
    accum_epochs <= tree_epochs;
  end

  assign sign_epochs = epoch_delay[EPOCH_DELAY_TO_SIGN-1];

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int n = 0; n < SAMPLES_PER_WORD; n++) begin
      seen = seen || sign_epochs[n];
      after_epoch[n] = seen;
    end
  end

  // Tap multiply and adder trees
  group_sum_t [NUM_TAPS-1:0][1:0] group_sums;

  ppy_corr_mac u_mac (
      .core_clk   (core_clk),
      .enable     (datapath_enable),
      .wiped_i    (wiped_i),
      .wiped_q    (wiped_q),
      .negate_i   (negate_i),
      .negate_q   (negate_q),
      .tap_bits   (tap_bits),
      .after_epoch(after_epoch),
      .group_sums (group_sums)
  );

  // Accumulators and dumps
  logic                         accum_load;
  logic                         dump_emit;
  logic                         swap_applied;
  logic       [GROUP_POS_W-1:0] epoch_position;
  accum_end_t                   accum_end;

  assign sums_read  = slot_valid && slot_time == SLOT_TIME_W'(DATA_CLOCK - 1);
  assign accum_load = slot_valid && slot_time == SLOT_TIME_W'(DATA_CLOCK);

  // Channel state at the first group, from the setup of this slot, which
  // holds until the next slot's load
  corr_ctx_t accum_start;

  always_comb begin
    accum_start = setup.state;
    accum_start.sums = setup.start ? '0 : ctx_read_data.sums;
    accum_start.period_prompt = setup.start ? '0 : ctx_read_data.period_prompt;
  end

  ppy_corr_accum u_accum (
      .core_clk              (core_clk),
      .core_rst_n            (core_rst_n),
      .load                  (accum_load),
      .start_state           (accum_start),
      .params                (params),
      .group_valid           (accum_valid),
      .group_index           (accum_group),
      .group_epochs          (accum_epochs),
      .group_sums            (group_sums),
      .corr_loops_dump_valid (corr_loops_dump_valid),
      .loops_corr_dump_ready (loops_corr_dump_ready),
      .corr_loops_dump       (corr_loops_dump),
      .dump_emit             (dump_emit),
      .corr_sync_prompt_valid(corr_sync_prompt_valid),
      .corr_sync_prompt      (corr_sync_prompt),
      .swap_applied          (swap_applied),
      .epoch_position        (epoch_position),
      .done                  (writeback_valid),
      .end_state             (accum_end)
  );

  // Context writeback
  always_comb begin
    ctx_write_data.sums = accum_end.sums;
    ctx_write_data.period_prompt = accum_end.period_prompt;
    ctx_write_data.history = history_end;
    ctx_write_data.last_code_rate = params.code_rate;
    ctx_write_data.last_carrier_freq = params.carrier_freq;
    ctx_write_data.generation = accum_end.generation;
    ctx_write_data.task_id = params.state.task_id;
    ctx_write_data.period_count = accum_end.period_count;
    ctx_write_data.opened = accum_end.opened;
    ctx_write_data.gap_pending = accum_end.gap_pending;
    ctx_write_data.first_of_gen = accum_end.first_of_gen;
    ctx_write_data.first_of_task = accum_end.first_of_task;
    ctx_write_data.epoch_at_start = code_end.epoch_at_start;
    ctx_write_data.sec_index = code_end.sec_index;
    ctx_write_data.mask_index = code_end.mask_index;
    ctx_write_data.code_frac = code_end.code_frac;
    ctx_write_data.chip = code_end.chip;
    ctx_write_data.cycle_count = end_cycles;
    ctx_write_data.carrier_phase = end_phase;
  end

  assign ctx_write_en = writeback_valid && params.run;

endmodule
