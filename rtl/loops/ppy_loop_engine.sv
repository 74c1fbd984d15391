// Loop update engine: one micro-program per dump on shared arithmetic units
//
// A fixed program of 90 operations runs over a small register file and
// four pipelined units (multiplier, adder, gain table, CORDIC). Operations
// issue in order, one a clock, and wait only for their own operands, so
// independent steps overlap in the unit pipelines. The dump and state inputs
// are read in place, and each register keeps only its own width and the
// write ports of the units that the program sends to it.
module ppy_loop_engine
  import ppy_pkg::*;
  import ppy_loops_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                              start,
    output logic                              idle,
    input  complex_sum_t                      start_prompt,
    input  complex_sum_t                      start_early,
    input  complex_sum_t                      start_late,
    input  logic         [          BW_W-1:0] start_pll_bw,
    input  logic         [          BW_W-1:0] start_fll_bw,
    input  logic         [          BW_W-1:0] start_dll_bw,
    input  logic         [TCOH_SAMPLES_W-1:0] start_samples,
    input  logic         [TCOH_SAMPLES_W-1:0] start_next_samples,
    input  logic         [              20:0] start_spacing_product,
    input  logic                              start_boc,
    input  logic                              start_tmboc,
    input  logic         [       EPOCH_W-1:0] start_shortfall,
    input  logic         [              31:0] start_ratio,
    input  logic         [        CHIP_W-1:0] start_code_len,
    input  logic                              start_wiped,
    input  logic                              start_truncated,
    input  logic                              start_same_interval,
    input  loop_state_t                       start_state,
    input  logic                              start_fll_enable,

    output logic               done,
    output logic        [31:0] done_carrier_word,
    output logic        [31:0] done_code_word,
    output logic signed [15:0] done_pll_error,
    output logic signed [15:0] done_fll_error,
    output logic signed [15:0] done_dll_error,
    output loop_state_t        done_state
);

  localparam int PROGRAM_LENGTH = 90;
  localparam int PC_W = $clog2(PROGRAM_LENGTH);
  localparam int TERM_OFFSET = 48;
  localparam int PF_W = EXP_W + MANT_W;

  function automatic micro_op_t op(micro_opcode_e opcode, reg_e dest, reg_e source_a,
                                   reg_e source_b, field_e field_a = FIELD_LOW_S,
                                   field_e field_b = FIELD_LOW_S, logic [5:0] shift = '0);
    op = '{opcode, dest, source_a, source_b, field_a, field_b, shift};
  endfunction

  // Program, ordered so that independent steps fill the gaps of the unit
  // pipelines; the order follows the data dependences only
  localparam micro_op_t PROGRAM[PROGRAM_LENGTH] = '{
      op(OP_NORM_PROMPT, R_PROMPT_NORM, R_PROMPT, R_ZERO),
      op(OP_PF_MUL, R_GAIN0, R_BW_PLL, R_SCALE),
      op(OP_PF_MUL, R_GAIN1, R_BW_FLL, R_SCALE),
      op(OP_RATIO, R_GAIN2, R_NEXT_SAMPLES, R_SAMPLES),
      op(OP_RATIO, R_GAIN9, R_SHORTFALL, R_SAMPLES, FIELD_LOW_U, FIELD_LOW_S),
      op(OP_IMUL, R_TEMP0, R_PROMPT_NORM, R_HISTORY),
      op(OP_IMUL, R_TEMP1, R_PROMPT_NORM, R_HISTORY, FIELD_HIGH_S, FIELD_HIGH_S),
      op(OP_IMUL, R_TEMP2, R_PROMPT_NORM, R_HISTORY, FIELD_HIGH_S, FIELD_LOW_S),
      op(OP_IMUL, R_TEMP3, R_PROMPT_NORM, R_HISTORY, FIELD_LOW_S, FIELD_HIGH_S),
      op(OP_VECTOR_PLL, R_PLL_ANGLE, R_PROMPT_NORM, R_ZERO),
      op(OP_ADD, R_TEMP0, R_TEMP0, R_TEMP1),
      op(OP_PF_MUL, R_GAIN3, R_GAIN0, R_SAMPLES),
      op(OP_SUB, R_TEMP1, R_TEMP2, R_TEMP3),
      op(OP_PF_MUL, R_GAIN4, R_GAIN1, R_SAMPLES),
      op(OP_NORM_EARLY_LATE, R_EL_NORM, R_EARLY, R_LATE),
      op(OP_ROW, R_ROW_PLL, R_GAIN3, R_ZERO),
      op(OP_NORM_PAIR, R_CROSS_DOT, R_TEMP1, R_TEMP0),
      op(OP_PF_MUL, R_GAIN5, R_GAIN0, R_GAIN3),
      op(OP_ROW, R_ROW_FLL, R_GAIN4, R_ZERO),
      op(OP_COEFF, R_GAIN6, R_ROW_PLL, R_ZERO, FIELD_LOW_S, FIELD_LOW_S, COEFF_P3),
      op(OP_VECTOR_FLL, R_FLL_ANGLE, R_CROSS_DOT, R_ZERO),
      op(OP_PF_MUL, R_GAIN3, R_GAIN5, R_GAIN3),
      op(OP_PF_MUL, R_GAIN4, R_GAIN1, R_GAIN4),
      op(OP_COEFF, R_GAIN7, R_ROW_FLL, R_ZERO, FIELD_LOW_S, FIELD_LOW_S, COEFF_S2),
      op(OP_RATIO, R_GAIN8, R_SAMPLES, R_NEXT_SAMPLES, FIELD_HIGH_S, FIELD_LOW_S),
      op(OP_PF_MUL, R_GAIN3, R_GAIN6, R_GAIN3),
      op(OP_VECTOR_MAG, R_MAG_E, R_EL_NORM, R_ZERO),
      op(OP_VECTOR_MAG, R_MAG_L, R_EL_NORM, R_ZERO, FIELD_HIGH_S, FIELD_LOW_S),
      op(OP_COEFF, R_GAIN6, R_ROW_FLL, R_ZERO, FIELD_LOW_S, FIELD_LOW_S, COEFF_S1),
      op(OP_PF_MUL, R_GAIN4, R_GAIN7, R_GAIN4),
      op(OP_TERM, R_TEMP0, R_PLL_ANGLE, R_GAIN3),
      op(OP_COEFF, R_GAIN3, R_ROW_PLL, R_ZERO, FIELD_LOW_S, FIELD_LOW_S, COEFF_P2),
      op(OP_CHUNK, R_TEMP4, R_RATE, R_GAIN9, FIELD_LOW_S, FIELD_LOW_S, 6'd0),
      op(OP_PF_MUL, R_GAIN1, R_GAIN6, R_GAIN1),
      op(OP_COEFF, R_GAIN6, R_ROW_PLL, R_ZERO, FIELD_LOW_S, FIELD_LOW_S, COEFF_P1),
      op(OP_CHUNK, R_TEMP5, R_RATE, R_GAIN9, FIELD_LOW_S, FIELD_LOW_S, 6'd16),
      op(OP_ADD, R_TEMP0, R_RATE, R_TEMP0),
      op(OP_PF_MUL, R_GAIN3, R_GAIN3, R_GAIN5),
      op(OP_ADD, R_TEMP4, R_TEMP4, R_TEMP5),
      op(OP_PF_MUL, R_GAIN5, R_BW_DLL, R_SCALE),
      op(OP_CHUNK, R_TEMP5, R_RATE, R_GAIN9, FIELD_LOW_S, FIELD_LOW_S, 6'd32),
      op(OP_PF_MUL, R_GAIN0, R_GAIN6, R_GAIN0),
      op(OP_TERM, R_TEMP1, R_FLL_ANGLE, R_GAIN4),
      op(OP_ADD, R_TEMP4, R_TEMP4, R_TEMP5),
      op(OP_TERM, R_TEMP2, R_FLL_ANGLE, R_GAIN1),
      op(OP_CHUNK, R_TEMP5, R_RATE, R_GAIN9, FIELD_LOW_S, FIELD_LOW_S, 6'd48),
      op(OP_TERM, R_TEMP3, R_PLL_ANGLE, R_GAIN3),
      op(OP_PF_MUL, R_GAIN1, R_GAIN5, R_SAMPLES),
      op(OP_ADD, R_TEMP4, R_TEMP4, R_TEMP5),
      op(OP_ADD, R_TEMP0, R_TEMP0, R_TEMP1),
      op(OP_PF_MUL, R_GAIN0, R_GAIN0, R_GAIN8),
      op(OP_ADD, R_FREQ, R_FREQ, R_TEMP3),
      op(OP_SUB, R_FREQ, R_FREQ, R_TEMP4),
      op(OP_LINEAR, R_DLL_ERROR, R_MAG_E, R_MAG_L),
      op(OP_CHUNK, R_TEMP1, R_TEMP0, R_GAIN2, FIELD_LOW_S, FIELD_LOW_S, 6'd0),
      op(OP_CHUNK, R_TEMP3, R_TEMP0, R_GAIN2, FIELD_LOW_S, FIELD_LOW_S, 6'd32),
      op(OP_CHUNK, R_TEMP4, R_TEMP0, R_GAIN2, FIELD_LOW_S, FIELD_LOW_S, 6'd48),
      op(OP_ROW, R_ROW_DLL, R_GAIN1, R_ZERO),
      op(OP_TERM, R_TEMP5, R_PLL_ANGLE, R_GAIN0),
      op(OP_ADD, R_FREQ, R_FREQ, R_TEMP2),
      op(OP_CHUNK, R_TEMP2, R_TEMP0, R_GAIN2, FIELD_LOW_S, FIELD_LOW_S, 6'd16),
      op(OP_ADD, R_TEMP3, R_TEMP3, R_TEMP4),
      op(OP_PF_MUL, R_GAIN0, R_GAIN5, R_GAIN1),
      op(OP_COEFF, R_GAIN1, R_ROW_DLL, R_ZERO, FIELD_LOW_S, FIELD_LOW_S, COEFF_S1),
      op(OP_ADD, R_TEMP1, R_TEMP1, R_TEMP2),
      op(OP_COEFF, R_GAIN2, R_ROW_DLL, R_ZERO, FIELD_LOW_S, FIELD_LOW_S, COEFF_S2),
      op(OP_ADD, R_TEMP2, R_FREQ, R_TEMP5),
      op(OP_PF_MUL, R_GAIN1, R_GAIN1, R_GAIN5),
      op(OP_ADD, R_RATE, R_TEMP1, R_TEMP3),
      op(OP_PF_MUL, R_GAIN0, R_GAIN2, R_GAIN0),
      op(OP_PF_MUL, R_GAIN1, R_GAIN1, R_SIGMA),
      op(OP_ADD_HALF, R_TEMP0, R_TEMP0, R_RATE),
      op(OP_PF_MUL, R_GAIN0, R_GAIN0, R_SIGMA),
      op(OP_PF_MUL, R_GAIN1, R_GAIN1, R_GAIN8),
      op(OP_ADD, R_CARRIER_WORD, R_TEMP2, R_TEMP0),
      op(OP_TERM, R_CODE_WORD, R_DLL_ERROR, R_GAIN0),
      op(OP_ADD, R_FREQ, R_FREQ, R_TEMP0),
      op(OP_TERM, R_TEMP0, R_DLL_ERROR, R_GAIN1),
      op(OP_DIFF_WORD, R_CARRIER_STEP, R_CARRIER_WORD, R_LAST_CARRIER),
      op(OP_ADD_SAT, R_CODE, R_CODE, R_CODE_WORD),
      op(OP_IMUL, R_TEMP1, R_CARRIER_STEP, R_RATIO, FIELD_LOW_U, FIELD_LOW_U, 6'd0),
      op(OP_IMUL, R_TEMP2, R_CARRIER_STEP, R_RATIO, FIELD_LOW_U, FIELD_HIGH_U, 6'd16),
      op(OP_IMUL, R_TEMP3, R_CARRIER_STEP, R_RATIO, FIELD_HIGH_S, FIELD_LOW_U, 6'd16),
      op(OP_IMUL, R_TEMP4, R_CARRIER_STEP, R_RATIO, FIELD_HIGH_S, FIELD_HIGH_U, 6'd32),
      op(OP_ADD, R_TEMP1, R_TEMP1, R_TEMP2),
      op(OP_ADD, R_TEMP2, R_TEMP3, R_TEMP4),
      op(OP_ADD, R_TEMP1, R_TEMP1, R_TEMP2),
      op(OP_ADD_SAT, R_CODE, R_CODE, R_TEMP1),
      op(OP_CLAMP_RATE, R_CODE_WORD, R_CODE, R_TEMP0),
      op(OP_END, R_ZERO, R_ZERO, R_ZERO)
  };

  // Yosys builds a 128-row ROM from the 7-bit pc, and at 33 bits a row it would
  // exceed the flow's 4,096-bit memory limit. We store the program as two
  // narrower ROMs and join them again after the read.
  localparam int OP_W = $bits(micro_op_t);
  localparam int HEAD_W = OP_W / 2 + 1;
  localparam int TAIL_W = OP_W - HEAD_W;
  typedef logic [HEAD_W-1:0] program_head_t[PROGRAM_LENGTH];
  typedef logic [TAIL_W-1:0] program_tail_t[PROGRAM_LENGTH];

  function automatic program_head_t program_heads();
    for (int k = 0; k < PROGRAM_LENGTH; k++) program_heads[k] = PROGRAM[k][OP_W-1-:HEAD_W];
  endfunction

  function automatic program_tail_t program_tails();
    for (int k = 0; k < PROGRAM_LENGTH; k++) program_tails[k] = PROGRAM[k][TAIL_W-1:0];
  endfunction

  localparam program_head_t PROGRAM_HEAD = program_heads();
  localparam program_tail_t PROGRAM_TAIL = program_tails();

  // Register use by the program, so that synthesis keeps only the read and
  // write paths that some operation takes
  typedef enum int {
    UNIT_MUL,
    UNIT_ALU,
    UNIT_TABLE,
    UNIT_CORDIC
  } unit_e;

  function automatic unit_e unit_of(micro_opcode_e opcode);
    case (opcode)
      OP_PF_MUL, OP_TERM, OP_IMUL, OP_CHUNK: return UNIT_MUL;
      OP_COEFF: return UNIT_TABLE;
      OP_VECTOR_MAG, OP_VECTOR_PLL, OP_VECTOR_FLL, OP_LINEAR, OP_RATIO: return UNIT_CORDIC;
      default: return UNIT_ALU;
    endcase
  endfunction

  typedef logic [NUM_REGS-1:0] reg_mask_t;

  function automatic reg_mask_t written_by(unit_e unit);
    written_by = '0;
    for (int k = 0; k < PROGRAM_LENGTH; k++) begin
      if (PROGRAM[k].opcode != OP_END && unit_of(PROGRAM[k].opcode) == unit)
        written_by[PROGRAM[k].dest] = 1'b1;
    end
  endfunction

  function automatic reg_mask_t read_as_a();
    read_as_a = '0;
    for (int k = 0; k < PROGRAM_LENGTH; k++) read_as_a[PROGRAM[k].source_a] = 1'b1;
  endfunction

  function automatic reg_mask_t read_as_b();
    read_as_b = '0;
    for (int k = 0; k < PROGRAM_LENGTH; k++) read_as_b[PROGRAM[k].source_b] = 1'b1;
  endfunction

  localparam reg_mask_t WRITE_MUL = written_by(UNIT_MUL);
  localparam reg_mask_t WRITE_ALU = written_by(UNIT_ALU);
  localparam reg_mask_t WRITE_TABLE = written_by(UNIT_TABLE);
  localparam reg_mask_t WRITE_CORDIC = written_by(UNIT_CORDIC);
  localparam reg_mask_t READ_A = read_as_a();
  localparam reg_mask_t READ_B = read_as_b();

  function automatic logic [63:0] pf_word(pf_t value);
    return {{(64 - PF_W) {1'b0}}, value};
  endfunction

  function automatic pf_t pf_norm(logic [31:0] value);
    pf_t result = '0;
    for (int n = 1; n <= 32; n++) begin
      if (value[n-1]) begin
        result.exponent = EXP_W'(n - 16);
        result.mantissa = (n >= 16) ? MANT_W'(value >> (n - 16)) : MANT_W'(value << (16 - n));
      end
    end
    return result;
  endfunction

  function automatic logic signed [16:0] field(logic [31:0] value, field_e select);
    case (select)
      FIELD_LOW_S: return {value[15], value[15:0]};
      FIELD_HIGH_S: return {value[31], value[31:16]};
      FIELD_LOW_U: return {1'b0, value[15:0]};
      default: return {1'b0, value[31:16]};
    endcase
  endfunction

  // Register file and issue
  logic        [        63:0] regs               [NUM_REGS];
  logic        [NUM_REGS-1:0] pending;
  logic                       running;
  logic        [    PC_W-1:0] pc;
  micro_op_t                  current;
  logic        [        63:0] operand_a;
  logic        [        63:0] operand_b;
  logic                       hazard;
  logic                       cordic_busy;
  logic                       issue;
  logic                       issue_mul;
  logic                       issue_alu;
  logic                       issue_table;
  logic                       issue_cordic;
  logic                       fll_enable;
  logic                       wiped;
  logic                       truncated;
  logic                       same_interval;
  logic signed [   EXP_W-1:0] ratio_exponent;
  logic signed [   EXP_W-1:0] shortfall_exponent;
  pf_t                        sigma;
  logic signed [        22:0] sigma_difference;
  logic signed [        22:0] sigma_floor;
  pf_t                        start_sigma;

  // Inputs read in place
  assign regs[R_ZERO]         = '0;
  assign regs[R_PROMPT]       = start_prompt;
  assign regs[R_EARLY]        = start_early;
  assign regs[R_LATE]         = start_late;
  assign regs[R_HISTORY]      = {32'd0, start_state.history_q, start_state.history_i};
  assign regs[R_BW_PLL]       = pf_word(pf_norm(32'(start_pll_bw)));
  assign regs[R_BW_FLL]       = pf_word(pf_norm(32'(start_fll_bw)));
  assign regs[R_BW_DLL]       = pf_word(pf_norm(32'(start_dll_bw)));
  assign regs[R_SAMPLES]      = pf_word(pf_norm(32'(start_samples)));
  assign regs[R_NEXT_SAMPLES] = pf_word(pf_norm(32'(start_next_samples)));
  assign regs[R_SCALE]        = pf_word(PF_BANDWIDTH_SCALE);
  assign regs[R_LAST_CARRIER] = {32'd0, start_state.last_carrier};
  assign regs[R_RATIO]        = {32'd0, start_ratio};
  assign regs[R_SIGMA]        = pf_word(sigma);
  assign regs[R_SHORTFALL]    = pf_word(pf_norm(32'(start_shortfall)));

  // Operand selection as an AND-OR over the registers that the program reads
  always_comb begin
    operand_a = '0;
    operand_b = '0;
    for (int r = 0; r < NUM_REGS; r++) begin
      if (READ_A[r] && current.source_a == reg_e'(r)) operand_a |= regs[r];
      if (READ_B[r] && current.source_b == reg_e'(r)) operand_b |= regs[r];
    end
  end

  assign current = micro_op_t'({PROGRAM_HEAD[pc], PROGRAM_TAIL[pc]});
  assign hazard = pending[current.source_a] || pending[current.source_b] || pending[current.dest];
  assign issue = running && (current.opcode != OP_END) && !hazard && !((unit_of(
      current.opcode
  ) == UNIT_CORDIC) && cordic_busy);
  assign issue_mul = issue && (unit_of(current.opcode) == UNIT_MUL);
  assign issue_table = issue && (current.opcode == OP_COEFF);
  assign issue_cordic = issue && (unit_of(current.opcode) == UNIT_CORDIC);
  assign issue_alu = issue && (unit_of(current.opcode) == UNIT_ALU);
  assign idle = !running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      pc      <= '0;
    end else if (start && !running) begin
      running <= 1'b1;
      pc      <= '0;
    end else if (issue) begin
      pc <= pc + PC_W'(1);
    end else if (done) begin
      running <= 1'b0;
    end
  end

  // Spacing factor and the exponent of the interval ratio, fixed for the dump
  always_comb begin
    if (start_boc) begin
      sigma_difference = (start_tmboc ? 23'(TMBOC_SPACING_FULL) : 23'(BOC_SPACING_FULL)) -
                         {1'b0, start_spacing_product, 1'b0};
      sigma_floor = 23'(BOC_SPACING_MIN);
      start_sigma.exponent = -EXP_W'(16);
    end else begin
      sigma_difference = 23'(SPACING_FULL) - 23'(start_spacing_product);
      sigma_floor = 23'(SPACING_MIN);
      start_sigma.exponent = -EXP_W'(15);
    end
    if (sigma_difference < sigma_floor) start_sigma.mantissa = MANT_W'(sigma_floor);
    else if (sigma_difference > 23'(SPACING_MAX)) start_sigma.mantissa = MANT_W'(SPACING_MAX);
    else start_sigma.mantissa = sigma_difference[MANT_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (start && !running) begin
      fll_enable     <= start_fll_enable;
      wiped          <= start_wiped;
      truncated      <= start_truncated;
      same_interval  <= start_same_interval;
      sigma          <= start_sigma;
      ratio_exponent <= regs[R_NEXT_SAMPLES][PF_W-1:MANT_W] - regs[R_SAMPLES][PF_W-1:MANT_W];
    end
  end

  // The shortfall arrives with the start, so its exponent is taken a clock
  // later. The shortfall ratio is issued well after that.
  always_ff @(posedge clk) begin
    if (running) begin
      shortfall_exponent <= regs[R_SHORTFALL][PF_W-1:MANT_W] - regs[R_SAMPLES][PF_W-1:MANT_W];
    end
  end

  assign done = running && (current.opcode == OP_END) && (pending == '0);

  // Multiplier: operands, product, scaling
  logic                 mul_valid_q   [3];
  micro_opcode_e        mul_opcode_q  [3];
  reg_e                 mul_dest_q    [3];
  logic          [63:0] mul_a_q;
  logic          [31:0] mul_b_q;
  field_e               mul_field_a_q;
  field_e               mul_field_b_q;
  logic          [ 5:0] mul_shift_q;
  logic signed   [33:0] product_q;
  logic signed   [11:0] scale_q;
  logic          [63:0] mul_result_q;
  pf_t                  mul_pf_a;
  pf_t                  mul_pf_b;
  logic signed   [16:0] factor_a;
  logic signed   [16:0] factor_b;
  logic signed   [11:0] scale;
  logic          [15:0] chunk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_q <= '{default: 1'b0};
    end else begin
      mul_valid_q[0] <= issue_mul;
      mul_valid_q[1] <= mul_valid_q[0];
      mul_valid_q[2] <= mul_valid_q[1];
    end
  end

  always_ff @(posedge clk) begin
    if (issue_mul) begin
      mul_opcode_q[0] <= current.opcode;
      mul_dest_q[0]   <= current.dest;
      mul_a_q         <= operand_a;
      mul_b_q         <= operand_b[31:0];
      mul_field_a_q   <= current.field_a;
      mul_field_b_q   <= current.field_b;
      mul_shift_q     <= current.shift;
    end
  end

  always_comb begin
    mul_pf_a = pf_t'(mul_a_q[PF_W-1:0]);
    mul_pf_b = pf_t'(mul_b_q[PF_W-1:0]);
    chunk = mul_a_q[mul_shift_q[5:4]*16+:16];
    unique case (mul_opcode_q[0])
      OP_PF_MUL: begin
        factor_a = {1'b0, mul_pf_a.mantissa};
        factor_b = {1'b0, mul_pf_b.mantissa};
        scale = 12'(mul_pf_a.exponent) + 12'(mul_pf_b.exponent);
      end
      OP_TERM: begin
        factor_a = field(mul_a_q[31:0], FIELD_LOW_S);
        factor_b = {1'b0, mul_pf_b.mantissa};
        scale = 12'(mul_pf_b.exponent) + 12'(TERM_OFFSET);
      end
      // The top piece of a 64-bit value is signed, the others unsigned.
      OP_CHUNK: begin
        factor_a = {(mul_shift_q[5:4] == 2'd3) && chunk[15], chunk};
        factor_b = {1'b0, mul_pf_b.mantissa};
        scale = 12'(mul_pf_b.exponent) + 12'(mul_shift_q);
      end
      default: begin
        factor_a = field(mul_a_q[31:0], mul_field_a_q);
        factor_b = field(mul_b_q, mul_field_b_q);
        scale = 12'(mul_shift_q);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (mul_valid_q[0]) begin
      mul_opcode_q[1] <= mul_opcode_q[0];
      mul_dest_q[1]   <= mul_dest_q[0];
      product_q       <= factor_a * factor_b;
      scale_q         <= scale;
    end
  end

  logic signed [63:0] product_wide;
  pf_t                product_pf;
  logic        [63:0] scaled;

  always_comb begin
    product_wide = 64'(product_q);
    if (product_q[31]) begin
      product_pf.mantissa = product_q[31:16];
      product_pf.exponent = EXP_W'(scale_q + 12'sd16);
    end else begin
      product_pf.mantissa = product_q[30:15];
      product_pf.exponent = EXP_W'(scale_q + 12'sd15);
    end
    if (scale_q >= 0) scaled = (scale_q > 63) ? '0 : product_wide << scale_q[5:0];
    else if (scale_q < -63) scaled = product_wide >>> 63;
    else scaled = product_wide >>> 6'(-scale_q);
  end

  always_ff @(posedge clk) begin
    if (mul_valid_q[1]) begin
      mul_dest_q[2] <= mul_dest_q[1];
      mul_result_q  <= (mul_opcode_q[1] == OP_PF_MUL) ? pf_word(product_pf) : scaled;
    end
  end

  // Adder and normalizer: operands, first half, second half
  logic                 alu_valid_q  [3];
  micro_opcode_e        alu_opcode_q [2];
  reg_e                 alu_dest_q   [3];
  logic          [63:0] alu_a_q;
  logic          [63:0] alu_b_q;
  logic          [63:0] alu_sum_q;
  logic                 alu_sign_a_q;
  logic                 alu_sign_b_q;
  logic signed   [33:0] norm_value_q [4];
  logic signed   [ 6:0] norm_shift_q;
  logic          [63:0] alu_result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_valid_q <= '{default: 1'b0};
    end else begin
      alu_valid_q[0] <= issue_alu;
      alu_valid_q[1] <= alu_valid_q[0];
      alu_valid_q[2] <= alu_valid_q[1];
    end
  end

  always_ff @(posedge clk) begin
    if (issue_alu) begin
      alu_opcode_q[0] <= current.opcode;
      alu_dest_q[0]   <= current.dest;
      alu_a_q         <= operand_a;
      alu_b_q         <= operand_b;
    end
  end

  logic signed [33:0] norm_value [4];
  logic        [33:0] norm_max;
  logic signed [ 6:0] norm_shift;
  logic        [63:0] alu_sum;
  logic        [31:0] word_diff;
  // verilator lint_off UNUSEDSIGNAL
  logic        [64:0] half_sum;
  // verilator lint_on UNUSEDSIGNAL
  pf_t                row_pf;
  logic signed [11:0] row_shift;

  always_comb begin
    norm_value = '{default: '0};
    unique case (alu_opcode_q[0])
      OP_NORM_PROMPT: begin
        norm_value[0] = 34'(signed'(alu_a_q[31:0]));
        norm_value[1] = 34'(signed'(alu_a_q[63:32]));
      end
      OP_NORM_EARLY_LATE: begin
        norm_value[0] = 34'(signed'(alu_a_q[31:0]));
        norm_value[1] = 34'(signed'(alu_a_q[63:32]));
        norm_value[2] = 34'(signed'(alu_b_q[31:0]));
        norm_value[3] = 34'(signed'(alu_b_q[63:32]));
      end
      OP_NORM_PAIR: begin
        norm_value[0] = alu_b_q[33:0];
        norm_value[1] = alu_a_q[33:0];
      end
      default: ;
    endcase
    norm_max = '0;
    for (int k = 0; k < 4; k++) begin
      logic [33:0] magnitude;
      magnitude = norm_value[k][33] ? 34'(-norm_value[k]) : 34'(norm_value[k]);
      if (magnitude > norm_max) norm_max = magnitude;
    end
    norm_shift = -7'sd15;
    for (int n = 1; n <= 34; n++) begin
      if (norm_max[n-1]) norm_shift = 7'(n - 15);
    end

    word_diff = alu_a_q[63:32] - alu_b_q[31:0];
    half_sum = {alu_a_q[63], alu_a_q} + {alu_b_q[63], alu_b_q};
    row_pf = pf_t'(alu_a_q[PF_W-1:0]);
    row_shift = -(12'(row_pf.exponent) + 12'sd10);
    unique case (alu_opcode_q[0])
      OP_ADD, OP_ADD_SAT, OP_CLAMP_RATE: alu_sum = alu_a_q + alu_b_q;
      OP_SUB: alu_sum = alu_a_q - alu_b_q;
      OP_DIFF_WORD: alu_sum = {{32{word_diff[31]}}, word_diff};
      OP_ADD_HALF: alu_sum = half_sum[64:1];
      OP_ROW: begin
        if (row_shift <= 0) alu_sum = 64'd512;
        else if (row_shift > 16) alu_sum = '0;
        else alu_sum = 64'(row_pf.mantissa >> row_shift[4:0]);
      end
      default: alu_sum = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (alu_valid_q[0]) begin
      alu_opcode_q[1] <= alu_opcode_q[0];
      alu_dest_q[1]   <= alu_dest_q[0];
      alu_sum_q       <= alu_sum;
      alu_sign_a_q    <= alu_a_q[63];
      alu_sign_b_q    <= alu_b_q[63];
      norm_value_q    <= norm_value;
      norm_shift_q    <= norm_shift;
    end
  end

  logic        [63:0] alu_result;
  logic               alu_overflow;
  logic        [63:0] alu_saturated;
  logic signed [31:0] high_word;
  logic        [16:0] row_rounded;
  logic               rate_limited;
  logic        [30:0] rate_limit;
  logic               rate_over;

  // Code rate limit, min(2^31 - 1, len << 22)
  //
  // The signed high word never exceeds 2^31 - 1, so only codes below 512
  // chips need a compare. Their limit has 22 low zero bits, and we compare 9
  // bits and OR the low bits instead of using a wide add. A length of 0,
  // which TRK never admits, gives the word 1.
  assign rate_limited = (start_code_len[CHIP_W-1:9] == '0);
  assign rate_limit = {start_code_len[8:0], 21'd0, start_code_len[8:0] == '0};
  assign rate_over = rate_limited && ((high_word[30:22] > start_code_len[8:0]) ||
                                      ((high_word[30:22] == start_code_len[8:0]) &&
                                       (high_word[21:0] != '0)));

  // Saturating add
  //
  // The overflow is decided here from the operand signs, not in the adder's
  // stage, to keep it off the 64-bit carry path.
  assign alu_overflow = (alu_sign_a_q == alu_sign_b_q) && (alu_sum_q[63] != alu_sign_a_q);
  assign alu_saturated = alu_overflow ? {alu_sign_a_q, {63{!alu_sign_a_q}}} : alu_sum_q;

  always_comb begin
    high_word   = alu_saturated[63:32];
    row_rounded = (alu_sum_q[16:0] + 17'd1) >> 1;
    alu_result  = alu_sum_q;
    unique case (alu_opcode_q[1])
      OP_ADD_SAT: alu_result = alu_saturated;
      OP_CLAMP_RATE: begin
        if (high_word < 1) alu_result = 64'd1;
        else if (rate_over) alu_result = {33'd0, rate_limit};
        else alu_result = {32'd0, high_word};
      end
      OP_ROW: alu_result = (row_rounded > 17'd256) ? 64'd256 : 64'(row_rounded);
      OP_NORM_PROMPT, OP_NORM_EARLY_LATE, OP_NORM_PAIR: begin
        for (int k = 0; k < 4; k++) begin
          if (norm_shift_q > 0) alu_result[16*k+:16] = 16'(norm_value_q[k] >>> norm_shift_q);
          else alu_result[16*k+:16] = 16'(norm_value_q[k] <<< (-norm_shift_q));
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (alu_valid_q[1]) begin
      alu_dest_q[2] <= alu_dest_q[1];
      alu_result_q  <= alu_result;
    end
  end

  // Gain table: registered row and step, interpolation, normalization
  logic                                       table_valid_q    [3];
  reg_e                                       table_dest_q     [3];
  logic        [            TABLE_STEP_W-1:0] table_fraction_q;
  logic        [           TABLE_VALUE_W-1:0] table_base;
  logic signed [           TABLE_VALUE_W-1:0] table_step;
  logic        [           TABLE_VALUE_W-1:0] table_base_q;
  logic signed [TABLE_VALUE_W+TABLE_STEP_W:0] table_offset_q;
  logic        [           TABLE_VALUE_W-1:0] table_value;
  pf_t                                        table_pf;
  logic        [                        63:0] table_result_q;

  ppy_loop_gain_table u_gain_table (
      .clk   (clk),
      .enable(issue_table),
      .row   (operand_a[TABLE_ROW_W-1:TABLE_STEP_W]),
      .coeff (current.shift[$clog2(NUM_COEFFS)-1:0]),
      .base  (table_base),
      .step  (table_step)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid_q <= '{default: 1'b0};
    end else begin
      table_valid_q[0] <= issue_table;
      table_valid_q[1] <= table_valid_q[0];
      table_valid_q[2] <= table_valid_q[1];
    end
  end

  always_ff @(posedge clk) begin
    if (issue_table) begin
      table_dest_q[0]  <= current.dest;
      table_fraction_q <= operand_a[TABLE_STEP_W-1:0];
    end
    if (table_valid_q[0]) begin
      table_dest_q[1] <= table_dest_q[0];
      table_base_q    <= table_base;
      table_offset_q  <= table_step * $signed({1'b0, table_fraction_q});
    end
    if (table_valid_q[1]) begin
      table_dest_q[2] <= table_dest_q[1];
      table_result_q  <= pf_word(table_pf);
    end
  end

  always_comb begin
    table_value = TABLE_VALUE_W'($signed({1'b0, table_base_q}) + (table_offset_q >>> TABLE_STEP_W));
    table_pf = pf_norm(32'(table_value));
    table_pf.exponent = table_pf.exponent - EXP_W'(TABLE_FRACTION);
  end

  // CORDIC
  typedef enum logic [1:0] {
    KIND_ANGLE,
    KIND_MAGNITUDE,
    KIND_RATIO,
    KIND_SHORTFALL
  } cordic_kind_e;

  localparam int TAG_W = $bits(reg_e) + 4;

  logic                        cordic_high_half;
  logic                        cordic_inverse_in;
  logic                        cordic_ratio;
  logic                        cordic_shortfall;
  logic                        cordic_zero_in;
  cordic_kind_e                cordic_kind_in;
  logic signed  [  NORM_W-1:0] cordic_x;
  logic signed  [  NORM_W-1:0] cordic_y;
  logic                        cordic_out_valid;
  logic signed  [ ANGLE_W-1:0] cordic_result;
  logic         [CORDIC_W-2:0] cordic_magnitude;
  logic         [   TAG_W-1:0] cordic_tag;
  reg_e                        cordic_dest;
  cordic_kind_e                cordic_kind;
  logic                        cordic_zero;
  logic                        cordic_inverse;
  logic         [        63:0] cordic_value;
  pf_t                         ratio_pf;

  always_comb begin
    cordic_high_half = (current.field_a == FIELD_HIGH_S);
    cordic_inverse_in = cordic_high_half;
    cordic_ratio = (current.opcode == OP_RATIO);
    if (cordic_ratio) begin
      cordic_x = operand_b[MANT_W-1:0];
      cordic_y = operand_a[MANT_W-1:0];
    end else if (cordic_high_half) begin
      cordic_x = operand_a[47:32];
      cordic_y = operand_a[63:48];
    end else begin
      cordic_x = operand_a[15:0];
      cordic_y = operand_a[31:16];
    end
    cordic_shortfall = cordic_ratio && (current.field_a == FIELD_LOW_U);
    cordic_zero_in = ((current.opcode == OP_VECTOR_FLL) && !fll_enable) ||
                     (truncated && (current.opcode inside {OP_VECTOR_PLL, OP_VECTOR_FLL, OP_LINEAR})) ||
                     (cordic_shortfall && (operand_a[MANT_W-1:0] == '0));
    if (current.opcode == OP_VECTOR_MAG) cordic_kind_in = KIND_MAGNITUDE;
    else if (cordic_shortfall) cordic_kind_in = KIND_SHORTFALL;
    else if (cordic_ratio) cordic_kind_in = KIND_RATIO;
    else cordic_kind_in = KIND_ANGLE;
  end

  ppy_loop_cordic #(
      .TAG_W(TAG_W)
  ) u_cordic (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (issue_cordic),
      .in_linear       (current.opcode inside {OP_LINEAR, OP_RATIO}),
      .in_ratio        (cordic_ratio),
      .in_four_quadrant(wiped && (current.opcode != OP_VECTOR_MAG)),
      .in_x            (cordic_x),
      .in_y            (cordic_y),
      .in_mag_early    (operand_a[CORDIC_W-2:0]),
      .in_mag_late     (operand_b[CORDIC_W-2:0]),
      .in_tag          ({current.dest, cordic_kind_in, cordic_zero_in, cordic_inverse_in}),
      .busy            (cordic_busy),
      .out_valid       (cordic_out_valid),
      .out_result      (cordic_result),
      .out_magnitude   (cordic_magnitude),
      .out_tag         (cordic_tag)
  );

  assign {cordic_dest, cordic_kind, cordic_zero, cordic_inverse} = cordic_tag;

  // The ratio op with the high field gives N / N_next, with the low
  // unsigned field (N - M) / N, and otherwise N_next / N.
  pf_t shortfall_pf;

  always_comb begin
    ratio_pf = pf_norm(32'(unsigned'(cordic_result)));
    shortfall_pf = ratio_pf;
    ratio_pf.exponent = ratio_pf.exponent - EXP_W'(15) +
                        (cordic_inverse ? -ratio_exponent : ratio_exponent);
    shortfall_pf.exponent = shortfall_pf.exponent - EXP_W'(15) + shortfall_exponent;
    if (same_interval) ratio_pf = PF_ONE;
    if (cordic_zero) cordic_value = '0;
    else if (cordic_kind == KIND_MAGNITUDE) cordic_value = 64'(cordic_magnitude);
    else if (cordic_kind == KIND_RATIO) cordic_value = pf_word(ratio_pf);
    else if (cordic_kind == KIND_SHORTFALL) cordic_value = pf_word(shortfall_pf);
    else cordic_value = 64'(unsigned'(cordic_result));
  end

  // Register writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int r = 0; r < NUM_REGS; r++) begin
        if (issue && (current.dest == reg_e'(r)) && (r != int'(R_ZERO))) pending[r] <= 1'b1;
        else if ((mul_valid_q[2] && mul_dest_q[2] == reg_e'(r)) ||
                 (alu_valid_q[2] && alu_dest_q[2] == reg_e'(r)) ||
                 (table_valid_q[2] && table_dest_q[2] == reg_e'(r)) ||
                 (cordic_out_valid && cordic_dest == reg_e'(r)))
          pending[r] <= 1'b0;
      end
    end
  end

  for (genvar r = FIRST_STORED_REG; r < NUM_REGS; r++) begin : g_reg
    localparam int W = reg_width(reg_e'(r));
    logic [W-1:0] value_q;

    always_ff @(posedge clk) begin
      if (start && !running && (r == int'(R_FREQ))) value_q <= W'(start_state.freq_integrator);
      if (start && !running && (r == int'(R_RATE))) value_q <= W'(start_state.freq_rate);
      if (start && !running && (r == int'(R_CODE))) value_q <= W'(start_state.code_integrator);
      if (WRITE_MUL[r] && mul_valid_q[2] && mul_dest_q[2] == reg_e'(r)) value_q <= W'(mul_result_q);
      if (WRITE_ALU[r] && alu_valid_q[2] && alu_dest_q[2] == reg_e'(r)) value_q <= W'(alu_result_q);
      if (WRITE_TABLE[r] && table_valid_q[2] && table_dest_q[2] == reg_e'(r))
        value_q <= W'(table_result_q);
      if (WRITE_CORDIC[r] && cordic_out_valid && cordic_dest == reg_e'(r))
        value_q <= W'(cordic_value);
    end

    assign regs[r] = 64'(value_q);
  end

  // Results
  assign done_carrier_word = regs[R_CARRIER_WORD][63:32];
  assign done_code_word = regs[R_CODE_WORD][31:0];
  assign done_pll_error = regs[R_PLL_ANGLE][15:0];
  assign done_fll_error = regs[R_FLL_ANGLE][15:0];
  assign done_dll_error = regs[R_DLL_ERROR][15:0];

  always_comb begin
    done_state                 = start_state;
    done_state.freq_integrator = regs[R_FREQ];
    done_state.freq_rate       = regs[R_RATE];
    done_state.code_integrator = regs[R_CODE];
    done_state.last_carrier    = regs[R_CARRIER_WORD][63:32];
    done_state.history_i       = regs[R_PROMPT_NORM][15:0];
    done_state.history_q       = regs[R_PROMPT_NORM][31:16];
    done_state.history_valid   = 1'b1;
  end

endmodule
