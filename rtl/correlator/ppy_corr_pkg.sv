// Correlator slot timing and internal structs
package ppy_corr_pkg;

  import ppy_pkg::*;

  // Slot timing in clocks from the slot's context read (slot time 0). Work of
  // one slot runs past 136 clocks and overlaps the start of the next slot.
  localparam int SLOT_TIME_W = 8;
  localparam int PRIME_CLOCK = 3;
  localparam int SCOUT_STEPS = 10;
  localparam int SCOUT_FIRST_CLOCK = 4;
  localparam int SWAP_DECIDE_CLOCK = SCOUT_FIRST_CLOCK + SCOUT_STEPS;
  localparam int BUSY_LAST_CLOCK = SWAP_DECIDE_CLOCK + 1;
  localparam int CODE_LOAD_CLOCK = 9;
  localparam int GROUP_OUT_CLOCK = CODE_LOAD_CLOCK + 3;
  localparam int TAP_LOOKAHEAD_GROUPS = 4;
  localparam int WINDOW_LOAD_CLOCK = GROUP_OUT_CLOCK + CODE_LATENCY - 1;
  localparam int DATA_CLOCK = GROUP_OUT_CLOCK + CODE_LATENCY + TAP_LOOKAHEAD_GROUPS + 1;
  localparam int CARRIER_LOAD_CLOCK = DATA_CLOCK - 2;
  localparam int READ_START_CLOCK = DATA_CLOCK - 2;
  localparam int FETCH_START_CLOCK = READ_START_CLOCK - 1;
  localparam int PARAM_LOAD_CLOCK = DATA_CLOCK - 1;

  // Epoch delay from the code group register to the tap-sign stage
  localparam int EPOCH_DELAY_TO_SIGN = DATA_CLOCK + 1 - GROUP_OUT_CLOCK;

  // Groups of eight samples
  localparam int GENERATED_GROUPS = 132;
  localparam int DATA_GROUPS = BLOCK_WORDS;
  localparam int GROUP_INDEX_W = 8;
  localparam int GROUP_POS_W = 3;
  localparam int SAMPLE_INDEX_W = 10;
  localparam int WINDOW_GROUPS = 2 * TAP_LOOKAHEAD_GROUPS + 1;
  localparam int WINDOW_W = WINDOW_GROUPS * SAMPLES_PER_WORD;
  localparam int WINDOW_CENTRE = TAP_LOOKAHEAD_GROUPS * SAMPLES_PER_WORD;
  localparam int HISTORY_W = MAX_SPACING;

  // The NCOs read their steps from the setup until their last group, so the
  // next slot writes its steps in the three clocks after that
  localparam int CODE_STEPS_CLOCK = CODE_LOAD_CLOCK + GENERATED_GROUPS + 1 - SLOT_CLOCKS;
  localparam int CARRIER_STEPS_CLOCK = CARRIER_LOAD_CLOCK + DATA_GROUPS + 2 - SLOT_CLOCKS;

  // Arithmetic widths
  localparam int STEP_W = CODE_FRAC_W + 3;
  localparam int ADVANCE_W = 3;
  localparam int TABLE_INDEX_W = TRIG_INDEX_W;
  localparam int WIPED_W = 10;
  localparam int GROUP_SUM_W = 13;
  localparam int SCOUT_W = CODE_FRAC_W + 11;
  localparam int SCOUT_REACH_CHIPS = 512;

  // Ripple-carry a + b + carry_in, for sums whose path has room for a carry
  // chain. The flow maps every + to a Kogge-Stone adder, which costs about a
  // third more cells at 32 bits. Callers widen the operands and keep the bits
  // they need, and synthesis drops the rest.
  localparam int RIPPLE_W = 36;

  function automatic logic [RIPPLE_W-1:0] ripple_sum(logic [RIPPLE_W-1:0] a,
                                                     logic [RIPPLE_W-1:0] b, logic carry_in);
    logic [RIPPLE_W-1:0] sum;
    logic carry;
    carry = carry_in;
    for (int k = 0; k < RIPPLE_W; k++) begin
      sum[k] = a[k] ^ b[k] ^ carry;
      carry  = (a[k] & b[k]) | (carry & (a[k] ^ b[k]));
    end
    return sum;
  endfunction

  // Channel state kept between blocks, one RAM word per channel
  typedef struct packed {
    complex_sum_t [NUM_TAPS-1:0] sums;
    logic signed [ACC_W-1:0]     period_prompt;
    logic [HISTORY_W-1:0]        history;
    logic [FREQ_W-1:0]           last_code_rate;
    logic [FREQ_W-1:0]           last_carrier_freq;
    generation_t                 generation;
    task_t                       task_id;
    logic [TCOH_W-1:0]           period_count;
    logic                        opened;
    logic                        gap_pending;
    logic                        first_of_gen;
    logic                        first_of_task;
    logic                        epoch_at_start;
    logic [SEC_LEN_W-1:0]        sec_index;
    logic [MASK33_W-1:0]         mask_index;
    logic [CODE_FRAC_W-1:0]      code_frac;
    logic [CHIP_W-1:0]           chip;
    logic [CYCLE_W-1:0]          cycle_count;
    logic [PHASE_W-1:0]          carrier_phase;
  } corr_ctx_t;

  // Everything one slot needs, built by the setup stage
  typedef struct packed {
    corr_ctx_t                 state;
    logic [8:1][PHASE_W-1:0]   carrier_steps;
    logic [8:1][STEP_W-1:0]    code_steps;
    logic signed [CHIP_W:0]    wrap_low;
    logic signed [CHIP_W:0]    wrap_high;
    logic [ADVANCE_W-1:0]      advance_low;
    logic [ADVANCE_W-1:0]      advance_high;
    logic                      first_epoch_valid;
    logic [SAMPLE_INDEX_W-1:0] first_epoch_sample;
    logic                      swap_armed;
    logic                      sec_restart;
    logic                      swap;
    chan_settings_t            shadow;
    chan_settings_t            active;
    logic [FREQ_W-1:0]         code_rate;
    logic [FREQ_W-1:0]         carrier_freq;
    block_index_t              block;
    channel_t                  channel;
    logic                      start;
    logic                      run;
  } slot_setup_t;

  // Code NCO state at the first sample of the next block
  typedef struct packed {
    logic                   epoch_at_start;
    logic [SEC_LEN_W-1:0]   sec_index;
    logic [MASK33_W-1:0]    mask_index;
    logic [CODE_FRAC_W-1:0] code_frac;
    logic [CHIP_W-1:0]      chip;
  } code_end_t;

  // Accumulator state after the last group of a slot
  typedef struct packed {
    complex_sum_t [NUM_TAPS-1:0] sums;
    logic signed [ACC_W-1:0]     period_prompt;
    generation_t                 generation;
    logic [TCOH_W-1:0]           period_count;
    logic                        opened;
    logic                        gap_pending;
    logic                        first_of_gen;
    logic                        first_of_task;
  } accum_end_t;

  // Group sums of one tap and one component (all, before the epoch)
  typedef struct packed {
    logic signed [GROUP_SUM_W-1:0] total;
    logic signed [GROUP_SUM_W-1:0] leading;
  } group_sum_t;

endpackage
