// Carrier wipe of one group of eight samples
module ppy_corr_wipe
  import ppy_pkg::*;
  import ppy_corr_pkg::*;
(
    input logic core_clk,

    input logic                                           wipe_valid,
    input logic [          WORD_W-1:0]                    sample_word,
    input logic [SAMPLES_PER_WORD-1:0][TABLE_INDEX_W-1:0] phase_index,

    output logic signed [SAMPLES_PER_WORD-1:0][WIPED_W-1:0] wiped_i,
    output logic signed [SAMPLES_PER_WORD-1:0][WIPED_W-1:0] wiped_q
);

  always_ff @(posedge core_clk) begin
    if (wipe_valid) begin
      for (int n = 0; n < SAMPLES_PER_WORD; n++) begin
        logic signed [SAMPLE_LEVEL_W-1:0] sample_i;
        logic signed [SAMPLE_LEVEL_W-1:0] sample_q;
        logic signed [TRIG_W-1:0] cosine;
        logic signed [TRIG_W-1:0] sine;
        sample_i = sample_level(sample_word[SAMPLE_W*n+:SAMPLE_CODE_W]);
        sample_q = sample_level(sample_word[SAMPLE_W*n+SAMPLE_CODE_W+:SAMPLE_CODE_W]);
        cosine = carrier_cos(phase_index[n]);
        sine = carrier_sin(phase_index[n]);
        wiped_i[n] <= WIPED_W'(sample_i * cosine) + WIPED_W'(sample_q * sine);
        wiped_q[n] <= WIPED_W'(sample_q * cosine) - WIPED_W'(sample_i * sine);
      end
    end
  end

endmodule
