// TRK start arithmetic for the channel manager.
//
// Works out the carrier word, the code rate and the code state at the first
// sample of the start block for one explicit TRK. Everything wide is serial:
// a shift-add multiplier forms Doppler x ratio and rate x Delta one 34-bit add
// a clock, and two restoring reducers take the chip modulo len and modulo 33.
// A command that fails the rate or reference-time check skips the propagation.
module ppy_chan_mgr_trk
  import ppy_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    input logic                   start,
    input logic [     FREQ_W-1:0] doppler,
    input logic [     FREQ_W-1:0] carrier_ratio,
    input logic [     FREQ_W-1:0] chip_rate_word,
    input logic [     FREQ_W-1:0] if_word,
    input logic [     CHIP_W-1:0] code_len,
    input logic [     CHIP_W-1:0] ref_chip,
    input logic [CODE_FRAC_W-1:0] ref_frac,
    input logic [      ARG_W-1:0] ref_time,
    input logic [     FREQ_W-1:0] start_sample,

    output logic                   done,
    output logic                   rate_bad,
    output logic                   ref_time_bad,
    output logic [     FREQ_W-1:0] carrier_freq,
    output logic [     FREQ_W-1:0] code_rate,
    output logic [     CHIP_W-1:0] init_chip,
    output logic [CODE_FRAC_W-1:0] init_frac,
    output logic [   MASK33_W-1:0] init_mask_index
);

  localparam int MUL_STEPS = 32;
  localparam int SUM_W = FREQ_W + 2;
  localparam int STEP_W = 6;
  localparam int REM_W = CHIP_W + 1;
  localparam int MASK_PERIOD = 33;
  localparam int BLOCK_SHIFT = $clog2(SAMPLES_PER_BLOCK);
  localparam int RATE_CHIP_LSB = FREQ_W - BLOCK_SHIFT;

  typedef enum logic [3:0] {
    IDLE,
    SETUP,
    RATIO_MUL,
    RATE,
    RATE_CHECK,
    DELTA_MUL,
    MOD_LEN,
    ADD_CHIP,
    MOD_33
  } step_e;

  step_e                step;
  logic  [  STEP_W-1:0] count;
  logic  [   SUM_W-1:0] acc_high;
  logic  [  FREQ_W-2:0] acc_low;
  logic  [  FREQ_W-1:0] multiplier;
  logic  [   SUM_W-1:0] addend;
  logic  [   SUM_W-1:0] acc_sum;
  logic  [   SUM_W-1:0] rate_sum;
  logic                 rate_range_bad;
  logic                 rate_len_bad;
  logic  [  FREQ_W-1:0] delta;
  logic  [  FREQ_W-1:0] dividend;
  logic  [   REM_W-1:0] remainder;
  logic  [   REM_W-1:0] remainder_shift;
  logic  [   REM_W-1:0] chip_sum;
  logic  [MASK33_W-1:0] mask_remainder;
  logic  [  MASK33_W:0] mask_shift;
  logic                 multiply_step;

  // Shared adder of both multiplies
  assign multiply_step = (step == RATIO_MUL) || (step == DELTA_MUL);
  always_comb begin
    addend = '0;
    if (multiplier[0]) begin
      if (step == RATIO_MUL) addend = {{2{doppler[FREQ_W-1]}}, doppler};
      else addend = {2'b00, code_rate};
    end
  end
  assign acc_sum = acc_high + addend;

  assign remainder_shift = {remainder[REM_W-2:0], dividend[FREQ_W-1]};
  assign chip_sum = remainder + {1'b0, ref_chip};
  assign mask_shift = {mask_remainder, init_chip[4'(CHIP_W-1)-count[3:0]]};

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      step  <= IDLE;
      count <= '0;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (step)
        IDLE: if (start) step <= SETUP;
        SETUP: begin
          count <= '0;
          step  <= RATIO_MUL;
        end
        RATIO_MUL: begin
          count <= count + 1'b1;
          if (count == STEP_W'(MUL_STEPS - 1)) step <= RATE;
        end
        RATE: step <= RATE_CHECK;
        RATE_CHECK: begin
          count <= '0;
          if (rate_bad || ref_time_bad) begin
            done <= 1'b1;
            step <= IDLE;
          end else begin
            step <= DELTA_MUL;
          end
        end
        DELTA_MUL: begin
          count <= count + 1'b1;
          if (count == STEP_W'(MUL_STEPS - 1)) begin
            count <= '0;
            step  <= MOD_LEN;
          end
        end
        MOD_LEN: begin
          count <= count + 1'b1;
          if (count == STEP_W'(FREQ_W - 1)) step <= ADD_CHIP;
        end
        ADD_CHIP: begin
          count <= '0;
          step  <= MOD_33;
        end
        MOD_33: begin
          count <= count + 1'b1;
          if (count == STEP_W'(CHIP_W - 1)) begin
            done <= 1'b1;
            step <= IDLE;
          end
        end
        default: step <= IDLE;
      endcase
    end
  end

  // Carrier word and Delta
  always_ff @(posedge core_clk) begin
    if (step == SETUP) begin
      carrier_freq <= if_word + doppler;
      delta <= start_sample - ref_time;
    end
  end
  assign ref_time_bad = delta[FREQ_W-1];

  // Shift-add multiplier
  always_ff @(posedge core_clk) begin
    if (step == SETUP) begin
      acc_high   <= '0;
      acc_low    <= '0;
      multiplier <= carrier_ratio;
    end else if (step == RATE_CHECK) begin
      // The reference fraction rides in the high word and comes out added to
      // the low product word after 32 shifts.
      acc_high   <= {2'b00, ref_frac};
      acc_low    <= '0;
      multiplier <= delta;
    end else if (multiply_step) begin
      acc_high   <= {acc_sum[SUM_W-1], acc_sum[SUM_W-1:1]};
      acc_low    <= {acc_sum[0], acc_low[FREQ_W-2:1]};
      multiplier <= {1'b0, multiplier[FREQ_W-1:1]};
    end
  end

  // Code rate, exact and signed
  always_ff @(posedge core_clk) begin
    if (step == RATE) rate_sum <= {2'b00, chip_rate_word} + acc_high;
  end
  assign code_rate = rate_sum[FREQ_W-1:0];

  // The rate must stay at or below len x 2^22, so a code period lasts at least
  // one block. Once the rate is known to be below 2^31 this needs only its
  // chip-per-block bits against len and an OR of the bits below them.
  assign rate_range_bad = (rate_sum == '0) || (rate_sum[SUM_W-1:FREQ_W-1] != '0);
  assign rate_len_bad = (CHIP_W'(rate_sum[FREQ_W-2:RATE_CHIP_LSB]) > code_len)
      || ((CHIP_W'(rate_sum[FREQ_W-2:RATE_CHIP_LSB]) == code_len)
          && (rate_sum[RATE_CHIP_LSB-1:0] != '0));
  assign rate_bad = rate_range_bad || rate_len_bad;

  // Chip modulo len, then plus the reference chip
  always_ff @(posedge core_clk) begin
    if (step == DELTA_MUL && count == STEP_W'(MUL_STEPS - 1)) begin
      dividend  <= acc_sum[FREQ_W:1];
      init_frac <= {acc_sum[0], acc_low};
      remainder <= '0;
    end else if (step == MOD_LEN) begin
      dividend <= {dividend[FREQ_W-2:0], 1'b0};
      if (remainder_shift >= {1'b0, code_len}) remainder <= remainder_shift - {1'b0, code_len};
      else remainder <= remainder_shift;
    end
  end

  always_ff @(posedge core_clk) begin
    if (step == ADD_CHIP) begin
      if (chip_sum >= {1'b0, code_len}) init_chip <= CHIP_W'(chip_sum - {1'b0, code_len});
      else init_chip <= chip_sum[CHIP_W-1:0];
    end
  end

  // Mask index, chip modulo 33
  always_ff @(posedge core_clk) begin
    if (step == ADD_CHIP) begin
      mask_remainder <= '0;
    end else if (step == MOD_33) begin
      if (mask_shift >= (MASK33_W + 1)'(MASK_PERIOD))
        mask_remainder <= MASK33_W'(mask_shift - (MASK33_W + 1)'(MASK_PERIOD));
      else mask_remainder <= MASK33_W'(mask_shift);
    end
  end
  assign init_mask_index = mask_remainder;

endmodule
