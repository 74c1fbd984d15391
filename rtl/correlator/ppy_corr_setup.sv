// Slot setup: context and manager reads, start, latch and swap decision
//
// At slot time 0 we read the channel's context and the manager's slot struct,
// then load a starting channel from the init fields and build everything the
// slot needs: the per-sample NCO steps, the code prime and a LATCH record. A
// pending shadow is armed at once when its epoch condition holds for the
// block's first code epoch, so the code NCO can apply it wherever that epoch
// falls. A scout then finds the epoch by bisection on the code NCO, and the
// swap is reported to the manager at slot time 15.
module ppy_corr_setup
  import ppy_pkg::*;
  import ppy_corr_pkg::*;
#(
    parameter int NUM_CHANNELS = 48,
    parameter int CTX_ADDR_W   = 6
) (
    input logic core_clk,
    input logic core_rst_n,

    input logic                           slot_valid,
    input logic         [SLOT_TIME_W-1:0] slot_time,
    input channel_t                       slot_channel,
    input logic                           slot_first,
    input logic                           slot_busy,
    input block_index_t                   block_index,
    input logic                           block_gap,

    output logic       corr_mgr_slot_read,
    output channel_t   corr_mgr_slot_channel,
    input  chan_slot_t mgr_corr_slot,
    output logic       corr_mgr_slot_busy,
    output channel_t   corr_mgr_slot_busy_channel,

    output logic                       ctx_read_en,
    output logic      [CTX_ADDR_W-1:0] ctx_read_addr,
    input  corr_ctx_t                  ctx_read_data,

    output logic        corr_code_prime_valid,
    output code_prime_t corr_code_prime,

    output logic         corr_mgr_swap_valid,
    output swap_report_t corr_mgr_swap,

    output logic    corr_host_record_valid,
    input  logic    host_corr_record_ready,
    output record_t corr_host_record,
    output logic    latch_emit,

    output slot_setup_t setup
);

  localparam logic [SLOT_TIME_W-1:0] CAPTURE_TIME = SLOT_TIME_W'(1);
  localparam logic [SLOT_TIME_W-1:0] LOAD_TIME = SLOT_TIME_W'(2);
  localparam logic [SLOT_TIME_W-1:0] SCOUT_INIT_TIME = SLOT_TIME_W'(PRIME_CLOCK);
  localparam logic [SLOT_TIME_W-1:0] SCOUT_LAST_TIME = SLOT_TIME_W'(SWAP_DECIDE_CLOCK - 1);
  localparam logic [SLOT_TIME_W-1:0] DECIDE_TIME = SLOT_TIME_W'(SWAP_DECIDE_CLOCK);
  localparam int RATE_SHIFT = SCOUT_STEPS - 1;
  localparam int SCOUT_STEP_W = FREQ_W + RATE_SHIFT;

  logic slot_at_capture;
  logic slot_at_load;
  logic slot_at_scout_init;
  logic slot_in_scout;
  logic slot_at_decide;

  assign slot_at_capture = slot_valid && slot_time == CAPTURE_TIME;
  assign slot_at_load = slot_valid && slot_time == LOAD_TIME;
  assign slot_at_scout_init = slot_valid && slot_time == SCOUT_INIT_TIME;
  assign slot_in_scout = slot_valid && slot_time > SCOUT_INIT_TIME && slot_time <= SCOUT_LAST_TIME;
  assign slot_at_decide = slot_valid && slot_time == DECIDE_TIME;

  // The manager is read at slot time 0 and the busy window lasts until the
  // swap report is out. The context is read a clock later, so that its word
  // is used straight from the RAM at the load and needs no register of its own.
  assign corr_mgr_slot_read = slot_first;
  assign corr_mgr_slot_channel = slot_channel;
  assign corr_mgr_slot_busy = slot_busy;
  assign corr_mgr_slot_busy_channel = slot_channel;
  assign ctx_read_en = slot_at_capture;
  assign ctx_read_addr = CTX_ADDR_W'(slot_channel);

  // Captured manager read. The settings and NCO words go straight into the
  // setup register, so their bits here have no load and synthesis drops them.
  // verilator lint_off UNUSEDSIGNAL
  chan_slot_t slot_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge core_clk) begin
    if (slot_at_capture) slot_q <= mgr_corr_slot;
  end

  // Start and run decision
  logic      [NUM_CHANNELS-1:0] running;
  logic      [  CTX_ADDR_W-1:0] channel_index;
  logic                         init_now;
  logic                         run_now;
  logic                         latch_now;
  corr_ctx_t                    init_state;
  corr_ctx_t                    state_now;

  assign channel_index = CTX_ADDR_W'(setup.channel);
  assign init_now = slot_q.enabled && slot_q.init_pending && slot_q.init_block == block_index;
  assign run_now = slot_q.enabled && (running[channel_index] || init_now);
  assign latch_now = run_now && slot_q.latch_pending && slot_q.latch_block == block_index;

  always_comb begin
    init_state = '0;
    init_state.chip = slot_q.init_chip;
    init_state.code_frac = slot_q.init_code_frac;
    init_state.mask_index = slot_q.init_mask_index;
    init_state.generation = slot_q.init_generation;
    init_state.task_id = slot_q.task_id;
    init_state.first_of_gen = 1'b1;
    init_state.first_of_task = 1'b1;

    state_now = init_now ? init_state : ctx_read_data;
    state_now.gap_pending = state_now.gap_pending || block_gap;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) running <= '0;
    else if (slot_at_load) running[channel_index] <= run_now;
  end

  // NCO steps n x word for the eight samples of a group. The NCOs read them
  // from the setup until their slot ends, so each slot builds its own only
  // after the previous slot's NCO is done, with one adder over three clocks.
  logic [2:0] code_step_at;
  logic [2:0] carrier_step_at;
  logic [ STEP_W-1:0] rate;
  logic [ STEP_W-1:0] code_multiple;
  logic [PHASE_W-1:0] freq;
  logic [PHASE_W-1:0] carrier_multiple;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      code_step_at[k] = slot_valid && slot_time == SLOT_TIME_W'(CODE_STEPS_CLOCK + k);
      carrier_step_at[k] = slot_valid && slot_time == SLOT_TIME_W'(CARRIER_STEPS_CLOCK + k);
    end
  end

  // 3 = 1 + 2, 5 = 3 + 2, 7 = 5 + 2
  always_comb begin
    logic [ STEP_W-1:0] code_base;
    logic [PHASE_W-1:0] carrier_base;
    rate = STEP_W'(setup.code_rate);
    freq = setup.carrier_freq;
    if (code_step_at[0]) code_base = rate;
    else if (code_step_at[1]) code_base = setup.code_steps[3];
    else code_base = setup.code_steps[5];
    if (carrier_step_at[0]) carrier_base = freq;
    else if (carrier_step_at[1]) carrier_base = setup.carrier_steps[3];
    else carrier_base = setup.carrier_steps[5];
    code_multiple = STEP_W'(ripple_sum(RIPPLE_W'(code_base), RIPPLE_W'(rate) << 1, 1'b0));
    carrier_multiple = PHASE_W'(ripple_sum(RIPPLE_W'(carrier_base), RIPPLE_W'(freq) << 1, 1'b0));
  end

  // Epoch scout. The residual starts at frac - (len - chip) x 2^32 and takes
  // rate x 2^b for b = 9 down to 0 while it stays negative, which leaves the
  // last sample before the wrap. The block reaches 1,023 x rate, just under
  // 511.5 chips, so at len - chip = 512 the fraction decides and only more
  // than 512 whole chips to go is out of reach.
  logic signed [       SCOUT_W-1:0] scout_residual;
  logic        [  SCOUT_STEP_W-1:0] scout_step;
  logic        [SAMPLE_INDEX_W-1:0] scout_count;
  logic                             scout_far;
  logic signed [          CHIP_W:0] chips_to_wrap;
  logic signed [       SCOUT_W-1:0] scout_trial;
  logic        [     CODE_FRAC_W:0] trial_low;
  logic        [SCOUT_W-CODE_FRAC_W-1:0] trial_high;

  assign chips_to_wrap = (CHIP_W + 1)'(ripple_sum(RIPPLE_W'(setup.active.code.code_len),
                                                  ~RIPPLE_W'(setup.state.chip), 1'b1));

  // The trial add is wider than one ripple sum, so it takes two in a chain
  assign trial_low = (CODE_FRAC_W + 1)'(ripple_sum(RIPPLE_W'(scout_residual[CODE_FRAC_W-1:0]),
                                                   RIPPLE_W'(scout_step[CODE_FRAC_W-1:0]), 1'b0));
  assign trial_high = (SCOUT_W - CODE_FRAC_W)'(ripple_sum(
      RIPPLE_W'(scout_residual[SCOUT_W-1:CODE_FRAC_W]),
      RIPPLE_W'(scout_step[SCOUT_STEP_W-1:CODE_FRAC_W]),
      trial_low[CODE_FRAC_W]
  ));
  assign scout_trial = {trial_high, trial_low[CODE_FRAC_W-1:0]};

  always_ff @(posedge core_clk) begin
    if (slot_at_scout_init) begin
      scout_residual <= $signed({-chips_to_wrap[SCOUT_W-CODE_FRAC_W-1:0], setup.state.code_frac});
      scout_step <= SCOUT_STEP_W'(setup.code_rate) << RATE_SHIFT;
      scout_count <= '0;
      scout_far <= chips_to_wrap > (CHIP_W + 1)'(SCOUT_REACH_CHIPS) || chips_to_wrap <= 0;
    end else if (slot_in_scout) begin
      if (scout_trial < 0) scout_residual <= scout_trial;
      scout_count <= {scout_count[SAMPLE_INDEX_W-2:0], scout_trial < 0};
      scout_step  <= scout_step >> 1;
    end
  end

  // Secondary-epoch condition at the block's first epoch. The index that
  // epoch would get, plus the advance, must wrap to 0.
  logic [SEC_LEN_W-1:0] first_sec_index;
  logic [  SEC_LEN_W:0] advanced_index;
  logic                 sec_epoch;

  always_comb begin
    if (setup.state.epoch_at_start) first_sec_index = setup.state.sec_index;
    else if ({1'b0, setup.state.sec_index} + 1'b1 >= {1'b0, setup.active.code.sec_len})
      first_sec_index = '0;
    else first_sec_index = setup.state.sec_index + 1'b1;
    advanced_index = {1'b0, first_sec_index} + {1'b0, slot_q.shadow_sec_advance};
    sec_epoch = advanced_index == '0 || advanced_index == {1'b0, setup.active.code.sec_len};
  end

  // First epoch of the block and swap decision
  logic                      first_epoch_valid;
  logic [SAMPLE_INDEX_W-1:0] first_epoch_sample;
  logic                      swap_now;

  always_comb begin
    if (setup.state.epoch_at_start) begin
      first_epoch_valid  = 1'b1;
      first_epoch_sample = '0;
    end else begin
      first_epoch_valid  = !scout_far && scout_count != '1;
      first_epoch_sample = scout_count + 1'b1;
    end
    swap_now = setup.swap_armed && first_epoch_valid;
  end

  // Code NCO wrap constants: chip + advance - len for both carries
  logic [CHIP_W:0] advance_wide;
  logic [CHIP_W:0] code_len_wide;

  logic [ADVANCE_W-1:0] advance;

  // Whole chips of 8 x rate, the top bits of the eighth code step
  assign advance = rate[STEP_W-4-:ADVANCE_W];
  assign advance_wide  = (CHIP_W + 1)'(advance);
  assign code_len_wide = {1'b0, setup.active.code.code_len};

  // Slot setup register
  always_ff @(posedge core_clk) begin
    if (slot_at_capture) begin
      setup.channel <= slot_channel;
      setup.carrier_freq <= mgr_corr_slot.carrier_freq;
      setup.code_rate <= mgr_corr_slot.code_rate;
      setup.active <= mgr_corr_slot.active;
      setup.shadow <= mgr_corr_slot.shadow;
    end
    if (slot_at_load) begin
      setup.run <= run_now;
      setup.start <= init_now;
      setup.block <= block_index;
      setup.state <= state_now;
      setup.swap_armed <= 1'b0;
      setup.swap <= 1'b0;
      setup.first_epoch_valid <= 1'b0;
      setup.first_epoch_sample <= '0;
    end
    if (slot_at_scout_init) begin
      setup.swap_armed <= setup.run && slot_q.shadow_pending &&
          (!slot_q.shadow_at_sec_epoch || sec_epoch);
      setup.sec_restart <= slot_q.shadow_sec_restart || slot_q.shadow_at_sec_epoch;
      setup.advance_low <= advance;
      setup.advance_high <= advance + 1'b1;
      setup.wrap_low <= $signed(advance_wide - code_len_wide);
      setup.wrap_high <= $signed(advance_wide + 1'b1 - code_len_wide);
    end
    if (code_step_at[0]) begin
      setup.code_steps[1] <= rate;
      setup.code_steps[2] <= rate << 1;
      setup.code_steps[3] <= code_multiple;
      setup.code_steps[4] <= rate << 2;
      setup.code_steps[6] <= code_multiple << 1;
      setup.code_steps[8] <= rate << 3;
    end
    if (code_step_at[1]) setup.code_steps[5] <= code_multiple;
    if (code_step_at[2]) setup.code_steps[7] <= code_multiple;
    if (carrier_step_at[0]) begin
      setup.carrier_steps[1] <= freq;
      setup.carrier_steps[2] <= freq << 1;
      setup.carrier_steps[3] <= carrier_multiple;
      setup.carrier_steps[4] <= freq << 2;
      setup.carrier_steps[6] <= carrier_multiple << 1;
      setup.carrier_steps[8] <= freq << 3;
    end
    if (carrier_step_at[1]) setup.carrier_steps[5] <= carrier_multiple;
    if (carrier_step_at[2]) setup.carrier_steps[7] <= carrier_multiple;
    if (slot_at_decide) begin
      setup.swap <= swap_now;
      setup.first_epoch_valid <= setup.run && first_epoch_valid;
      setup.first_epoch_sample <= first_epoch_sample;
    end
  end

  // Code prime, one clock after the load. Its fields are setup registers,
  // which hold until the next slot.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) corr_code_prime_valid <= 1'b0;
    else corr_code_prime_valid <= slot_at_load && run_now;
  end

  always_comb begin
    corr_code_prime.cfg = setup.active.code;
    corr_code_prime.chip = setup.state.chip;
    corr_code_prime.sec_index = setup.state.sec_index;
  end

  // Swap report, also from setup registers apart from the new generation
  generation_t swap_generation;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) corr_mgr_swap_valid <= 1'b0;
    else corr_mgr_swap_valid <= slot_at_decide && swap_now;
  end

  always_ff @(posedge core_clk) begin
    if (slot_at_decide) swap_generation <= setup.state.generation + 1'b1;
  end

  always_comb begin
    corr_mgr_swap.channel = setup.channel;
    corr_mgr_swap.generation = swap_generation;
    corr_mgr_swap.epoch_time = {setup.block, setup.first_epoch_sample};
    corr_mgr_swap.shadow_version = slot_q.shadow_version;
  end

  // LATCH record from the state at the block's first sample
  record_t latch_record;

  always_comb begin
    latch_record = '0;
    latch_record.rtype = REC_LATCH;
    latch_record.channel = 8'(setup.channel);
    latch_record.generation = state_now.generation;
    latch_record.sample_time = {block_index, SAMPLE_INDEX_W'(0)};
    latch_record.payload[0+:64] = {state_now.cycle_count, state_now.carrier_phase};
    latch_record.payload[64+:64] = {
      5'd0, state_now.sec_index, 2'd0, state_now.chip, state_now.code_frac
    };
    latch_record.payload[128+:64] = {setup.code_rate, setup.carrier_freq};
    latch_record.payload[192+:64] = 64'(state_now.period_count);
  end

  assign latch_emit = slot_at_load && latch_now;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) corr_host_record_valid <= 1'b0;
    else if (latch_emit) corr_host_record_valid <= 1'b1;
    else if (host_corr_record_ready) corr_host_record_valid <= 1'b0;
  end

  // A record still waiting is kept; the checker flags the lost one.
  always_ff @(posedge core_clk) begin
    if (latch_emit && (!corr_host_record_valid || host_corr_record_ready)) begin
      corr_host_record <= latch_record;
    end
  end

endmodule
