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
    input logic enable,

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

  // Odd sample magnitude times a table magnitude as shifted ripple-carry adds
  function automatic logic [PRODUCT_W-1:0] scale(logic [SAMPLE_CODE_W-1:0] magnitude,
                                                 logic [TRIG_W-2:0] entry);
    logic [RIPPLE_W-1:0] product;
    product = RIPPLE_W'(entry);
    for (int k = 1; k < SAMPLE_CODE_W; k++) begin
      product = ripple_sum(product, magnitude[k] ? RIPPLE_W'(entry) << k : '0, 1'b0);
    end
    return PRODUCT_W'(product);
  endfunction

  // first + second or first - second
  function automatic logic signed [WIPED_W-1:0] add_or_subtract(logic [PRODUCT_W-1:0] first,
                                                                logic [PRODUCT_W-1:0] second,
                                                                logic subtract);
    return WIPED_W'(ripple_sum(RIPPLE_W'(first), RIPPLE_W'(second) ^ {RIPPLE_W{subtract}},
                               subtract));
  endfunction

  // The register loads on every clock of a slot's groups and sits behind a
  // clock gate between them. Only valid groups are ever accumulated, so it
  // needs no other enable.
  logic datapath_clk;

  ppy_clock_gate u_gate (
      .clk        (core_clk),
      .enable     (enable),
      .test_enable(1'b0),
      .gated_clk  (datapath_clk)
  );

  for (genvar n = 0; n < SAMPLES_PER_WORD; n++) begin : g_sample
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

    assign code_i = sample_word[SAMPLE_W*n+:SAMPLE_CODE_W];
    assign code_q = sample_word[SAMPLE_W*n+SAMPLE_CODE_W+:SAMPLE_CODE_W];
    assign magnitude_i = {code_i[SAMPLE_CODE_W-2:0], 1'b1};
    assign magnitude_q = {code_q[SAMPLE_CODE_W-2:0], 1'b1};

    // Odd quadrants read the table backwards and swap cosine and sine
    assign quadrant = phase_index[n][TABLE_INDEX_W-1-:2];
    assign position = phase_index[n][OCTANT_W-1:0] ^ {OCTANT_W{quadrant[0]}};
    assign cosine = carrier_magnitude(position);
    assign sine = carrier_magnitude(~position);
    assign cosine_negative = quadrant[1] ^ quadrant[0];
    assign sine_negative = quadrant[1];

    // Signs of sI cos, sQ sin, sQ cos and sI sin
    assign sign[0] = code_i[SAMPLE_CODE_W-1] ^ cosine_negative;
    assign sign[1] = code_q[SAMPLE_CODE_W-1] ^ sine_negative;
    assign sign[2] = code_q[SAMPLE_CODE_W-1] ^ cosine_negative;
    assign sign[3] = code_i[SAMPLE_CODE_W-1] ^ sine_negative;

    // wI = sI cos + sQ sin and wQ = sQ cos - sI sin
    logic signed [WIPED_W-1:0] wiped_i_q;
    logic signed [WIPED_W-1:0] wiped_q_q;
    logic negate_i_q;
    logic negate_q_q;

    always_ff @(posedge datapath_clk) begin
      wiped_i_q <= add_or_subtract(scale(magnitude_i, cosine), scale(magnitude_q, sine),
                                   sign[0] ^ sign[1]);
      wiped_q_q <= add_or_subtract(scale(magnitude_q, cosine), scale(magnitude_i, sine),
                                   !(sign[2] ^ sign[3]));
      negate_i_q <= sign[0];
      negate_q_q <= sign[2];
    end

    assign wiped_i[n]  = wiped_i_q;
    assign wiped_q[n]  = wiped_q_q;
    assign negate_i[n] = negate_i_q;
    assign negate_q[n] = negate_q_q;
  end

endmodule
