// Loops unit formats and micro-program encoding
package ppy_loops_pkg;

  // Gains and bandwidth terms as mantissa times a power of two
  localparam int MANT_W = 16;
  localparam int EXP_W = 10;
  typedef struct packed {
    logic signed [EXP_W-1:0] exponent;
    logic [MANT_W-1:0]       mantissa;
  } pf_t;

  // 1 / (8 * 40.92 MHz) in 0.125 Hz bandwidth units
  localparam pf_t PF_BANDWIDTH_SCALE = '{exponent: -10'sd44, mantissa: 16'd53740};

  // Gain table: 17 rows over Bn*T, entries are coefficients times 2^14
  localparam int TABLE_ROW_W = 9;
  localparam int TABLE_INDEX_W = 5;
  localparam int TABLE_STEP_W = 4;
  localparam int TABLE_VALUE_W = 16;
  localparam int TABLE_FRACTION = 14;
  localparam int NUM_COEFFS = 5;
  localparam logic [5:0] COEFF_P1 = 6'd0;
  localparam logic [5:0] COEFF_P2 = 6'd1;
  localparam logic [5:0] COEFF_P3 = 6'd2;
  localparam logic [5:0] COEFF_S1 = 6'd3;
  localparam logic [5:0] COEFF_S2 = 6'd4;

  // Gain of exactly one, used when the interval length does not change
  localparam pf_t PF_ONE = '{exponent: -10'sd15, mantissa: 16'd32768};

  // Spacing factor limits, BPSK in units of 2^-15 and BOC in units of 2^-16
  localparam int SPACING_FULL = 65536;
  localparam int SPACING_MIN = 4096;
  localparam int SPACING_MAX = 65535;
  localparam int BOC_SPACING_FULL = 43691;
  // 66/179 in units of 2^-16, the TMBOC factor at zero spacing
  localparam int TMBOC_SPACING_FULL = 24164;
  localparam int BOC_SPACING_MIN = 256;

  // Low bits of the epoch time kept for the length of a truncated interval
  localparam int EPOCH_W = 24;

  // CORDIC
  localparam int CORDIC_ITERATIONS = 16;
  localparam int CORDIC_W = 20;
  localparam int ANGLE_W = 16;
  localparam int NORM_W = 16;

  // Filter state of one channel
  typedef struct packed {
    logic signed [63:0] code_integrator;
    logic signed [63:0] freq_rate;
    logic signed [63:0] freq_integrator;
    logic [EPOCH_W-1:0] last_epoch;
    logic [31:0]        last_carrier;
    logic [15:0]        history_q;
    logic [15:0]        history_i;
    logic               history_valid;
    logic [7:0]         task_id;
  } loop_state_t;

  // Micro-program registers. The first group are the dump and state inputs,
  // which are read in place and never written. The gain registers hold the
  // bandwidth terms, the ratios and the gains in turn.
  typedef enum logic [5:0] {
    R_ZERO,
    R_PROMPT,
    R_EARLY,
    R_LATE,
    R_HISTORY,
    R_BW_PLL,
    R_BW_FLL,
    R_BW_DLL,
    R_SAMPLES,
    R_NEXT_SAMPLES,
    R_SCALE,
    R_LAST_CARRIER,
    R_RATIO,
    R_SIGMA,
    R_SHORTFALL,
    R_FREQ,
    R_RATE,
    R_CODE,
    R_PROMPT_NORM,
    R_EL_NORM,
    R_PLL_ANGLE,
    R_MAG_E,
    R_MAG_L,
    R_FLL_ANGLE,
    R_DLL_ERROR,
    R_TEMP0,
    R_TEMP1,
    R_TEMP2,
    R_TEMP3,
    R_TEMP4,
    R_TEMP5,
    R_CROSS_DOT,
    R_GAIN0,
    R_GAIN1,
    R_GAIN2,
    R_GAIN3,
    R_GAIN4,
    R_GAIN5,
    R_GAIN6,
    R_GAIN7,
    R_GAIN8,
    R_GAIN9,
    R_ROW_PLL,
    R_ROW_FLL,
    R_ROW_DLL,
    R_CARRIER_WORD,
    R_CARRIER_STEP,
    R_CODE_WORD
  } reg_e;
  localparam int NUM_REGS = 48;
  localparam int FIRST_STORED_REG = 15;

  // Stored width of each register, in reg_e order
  function automatic int reg_width(reg_e r);
    case (r)
      R_FREQ, R_RATE, R_CODE, R_EL_NORM, R_TEMP0, R_TEMP1, R_TEMP2, R_TEMP3, R_TEMP4, R_TEMP5,
          R_CARRIER_WORD, R_CODE_WORD:
      return 64;
      R_PROMPT_NORM, R_CROSS_DOT, R_CARRIER_STEP: return 32;
      R_MAG_E, R_MAG_L: return CORDIC_W - 1;
      R_PLL_ANGLE, R_FLL_ANGLE, R_DLL_ERROR: return ANGLE_W;
      R_ROW_PLL, R_ROW_FLL, R_ROW_DLL: return TABLE_ROW_W;
      default: return EXP_W + MANT_W;
    endcase
  endfunction

  typedef enum logic [4:0] {
    OP_END,
    // multiplier
    OP_PF_MUL,
    OP_TERM,
    OP_IMUL,
    OP_CHUNK,
    // adder
    OP_ADD,
    OP_ADD_SAT,
    OP_SUB,
    OP_ADD_HALF,
    OP_DIFF_WORD,
    OP_CLAMP_RATE,
    OP_ROW,
    OP_NORM_PROMPT,
    OP_NORM_EARLY_LATE,
    OP_NORM_PAIR,
    // table
    OP_COEFF,
    // CORDIC
    OP_VECTOR_MAG,
    OP_VECTOR_PLL,
    OP_VECTOR_FLL,
    OP_LINEAR,
    OP_RATIO
  } micro_opcode_e;

  // Operand fields of OP_IMUL and the half select of OP_VECTOR_MAG
  typedef enum logic [1:0] {
    FIELD_LOW_S,
    FIELD_HIGH_S,
    FIELD_LOW_U,
    FIELD_HIGH_U
  } field_e;

  typedef struct packed {
    micro_opcode_e opcode;
    reg_e          dest;
    reg_e          source_a;
    reg_e          source_b;
    field_e        field_a;
    field_e        field_b;
    logic [5:0]    shift;
  } micro_op_t;

endpackage
