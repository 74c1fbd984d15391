// Carrier wipe of one group of eight samples
//
// We fold the 32-entry phase into a quadrant and an octant position, so the
// cosine and sine magnitudes come from one eight-entry table and each product
// is a small unsigned multiply. Each output leaves as a value and a negate
// bit, and the MAC folds the negation into its tap signs.
module ppy_corr_wipe
  import ppy_pkg::*;
  import ppy_corr_pkg::*;
(
    input logic core_clk,

    input logic [          WORD_W-1:0]                    sample_word,
    input logic [SAMPLES_PER_WORD-1:0][TABLE_INDEX_W-1:0] phase_index,

    output logic signed [SAMPLES_PER_WORD-1:0][WIPED_W-1:0] wiped_i,
    output logic signed [SAMPLES_PER_WORD-1:0][WIPED_W-1:0] wiped_q,
    output logic        [SAMPLES_PER_WORD-1:0]              negate_i,
    output logic        [SAMPLES_PER_WORD-1:0]              negate_q
);

  localparam int OCTANT_W = TABLE_INDEX_W - 2;
  localparam int PRODUCT_W = SAMPLE_CODE_W + TRIG_W - 2;

  // Carrier table magnitude at octant position j, for j = 0 to 7
  function automatic logic [TRIG_W-2:0] carrier_magnitude(logic [OCTANT_W-1:0] position);
    case (position)
      3'd0: return 5'd16;
      3'd1: return 5'd15;
      3'd2: return 5'd14;
      3'd3: return 5'd12;
      3'd4: return 5'd10;
      3'd5: return 5'd8;
      3'd6: return 5'd5;
      default: return 5'd2;
    endcase
  endfunction

  // first + second or first - second, in one adder with the carry in the low bit
  function automatic logic signed [WIPED_W-1:0] add_or_subtract(logic [PRODUCT_W-1:0] first,
                                                                logic [PRODUCT_W-1:0] second,
                                                                logic subtract);
    // verilator lint_off UNUSEDSIGNAL
    logic [WIPED_W:0] sum;
    // verilator lint_on UNUSEDSIGNAL
    sum = {(WIPED_W - PRODUCT_W)'(0), first, 1'b1} +
        {WIPED_W'(second) ^ {WIPED_W{subtract}}, subtract};
    return sum[WIPED_W:1];
  endfunction

  // The register loads every clock. Its input holds between slots and only
  // valid groups are ever accumulated, so it needs no enable.
  always_ff @(posedge core_clk) begin
    for (int n = 0; n < SAMPLES_PER_WORD; n++) begin
      logic [SAMPLE_CODE_W-1:0] code_i;
      logic [SAMPLE_CODE_W-1:0] code_q;
      logic [SAMPLE_CODE_W-1:0] magnitude_i;
      logic [SAMPLE_CODE_W-1:0] magnitude_q;
      logic [1:0] quadrant;
      logic [OCTANT_W-1:0] position;
      logic [TRIG_W-2:0] cosine;
      logic [TRIG_W-2:0] sine;
      logic cosine_negative;
      logic sine_negative;
      logic [3:0] sign;

      code_i = sample_word[SAMPLE_W*n+:SAMPLE_CODE_W];
      code_q = sample_word[SAMPLE_W*n+SAMPLE_CODE_W+:SAMPLE_CODE_W];
      magnitude_i = {code_i[SAMPLE_CODE_W-2:0], 1'b1};
      magnitude_q = {code_q[SAMPLE_CODE_W-2:0], 1'b1};

      // Odd quadrants read the table backwards and swap cosine and sine
      quadrant = phase_index[n][TABLE_INDEX_W-1-:2];
      position = phase_index[n][OCTANT_W-1:0] ^ {OCTANT_W{quadrant[0]}};
      cosine = carrier_magnitude(position);
      sine = carrier_magnitude(~position);
      cosine_negative = quadrant[1] ^ quadrant[0];
      sine_negative = quadrant[1];

      // Signs of sI cos, sQ sin, sQ cos and sI sin
      sign[0] = code_i[SAMPLE_CODE_W-1] ^ cosine_negative;
      sign[1] = code_q[SAMPLE_CODE_W-1] ^ sine_negative;
      sign[2] = code_q[SAMPLE_CODE_W-1] ^ cosine_negative;
      sign[3] = code_i[SAMPLE_CODE_W-1] ^ sine_negative;

      // wI = sI cos + sQ sin and wQ = sQ cos - sI sin
      wiped_i[n] <= add_or_subtract(PRODUCT_W'(magnitude_i * cosine),
                                    PRODUCT_W'(magnitude_q * sine), sign[0] ^ sign[1]);
      wiped_q[n] <= add_or_subtract(PRODUCT_W'(magnitude_q * cosine),
                                    PRODUCT_W'(magnitude_i * sine), !(sign[2] ^ sign[3]));
      negate_i[n] <= sign[0];
      negate_q[n] <= sign[2];
    end
  end

endmodule
