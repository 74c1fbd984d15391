// Replica modulation: subcarrier and secondary wipe on looked-up chips
//
// Takes the primary chips and the two secondary bits of a group in the clock
// the group arrives and returns the replica bits three clocks later. Stage 1
// forms the subcarrier and the secondary term per sample, stage 2 combines
// them with the chip, and the result is registered onto the port.
module ppy_code_replica
  import ppy_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                               group_valid_s0,
    input logic        [SAMPLES_PER_WORD-1:0]                 code_bits_s0,
    input logic                                               sec_before_s0,
    input logic                                               sec_after_s0,
    input logic        [SAMPLES_PER_WORD-1:0]                 wrap_mask_s0,
    input logic        [SAMPLES_PER_WORD-1:0][FRAC_TAP_W-1:0] frac_s0,
    input logic        [SAMPLES_PER_WORD-1:0]                 mask_bits_s0,
    input modulation_e                                        modulation_s0,
    input logic                                               wipe_before_s0,
    input logic                                               polarity_before_s0,
    input logic                                               wipe_after_s0,
    input logic                                               polarity_after_s0,

    output logic                        replica_valid,
    output logic [SAMPLES_PER_WORD-1:0] replica
);

  localparam int TRIPLE_W = FRAC_TAP_W + 2;

  logic                                               valid_s1;
  logic        [SAMPLES_PER_WORD-1:0]                 code_bits_s1;
  logic                                               sec_before_s1;
  logic                                               sec_after_s1;
  logic        [SAMPLES_PER_WORD-1:0]                 wrap_mask_s1;
  logic        [SAMPLES_PER_WORD-1:0][FRAC_TAP_W-1:0] frac_s1;
  logic        [SAMPLES_PER_WORD-1:0]                 mask_bits_s1;
  modulation_e                                        modulation_s1;
  logic                                               wipe_before_s1;
  logic                                               polarity_before_s1;
  logic                                               wipe_after_s1;
  logic                                               polarity_after_s1;

  logic        [SAMPLES_PER_WORD-1:0]                 subcarrier_s1;
  logic        [SAMPLES_PER_WORD-1:0]                 secondary_s1;

  logic                                               valid_s2;
  logic        [SAMPLES_PER_WORD-1:0]                 code_bits_s2;
  logic        [SAMPLES_PER_WORD-1:0]                 subcarrier_s2;
  logic        [SAMPLES_PER_WORD-1:0]                 secondary_s2;

  // Stage 1 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= group_valid_s0;
  end

  always_ff @(posedge clk) begin
    if (group_valid_s0) begin
      code_bits_s1       <= code_bits_s0;
      sec_before_s1      <= sec_before_s0;
      sec_after_s1       <= sec_after_s0;
      wrap_mask_s1       <= wrap_mask_s0;
      frac_s1            <= frac_s0;
      mask_bits_s1       <= mask_bits_s0;
      modulation_s1      <= modulation_s0;
      wipe_before_s1     <= wipe_before_s0;
      polarity_before_s1 <= polarity_before_s0;
      wipe_after_s1      <= wipe_after_s0;
      polarity_after_s1  <= polarity_after_s0;
    end
  end

  // Subcarrier and secondary term
  for (genvar n = 0; n < SAMPLES_PER_WORD; n++) begin : g_sample
    logic boc11_sign;
    logic boc61_sign;

    assign boc11_sign = frac_s1[n][FRAC_TAP_W-1];
    // Bit 8 of 12f is bit 6 of 3f.
    assign boc61_sign = 1'((TRIPLE_W'(frac_s1[n]) + TRIPLE_W'({frac_s1[n], 1'b0})) >> 6);

    always_comb begin
      case (modulation_s1)
        MOD_BOC11: subcarrier_s1[n] = boc11_sign;
        MOD_TMBOC: subcarrier_s1[n] = mask_bits_s1[n] ? boc61_sign : boc11_sign;
        default:   subcarrier_s1[n] = 1'b0;
      endcase
    end

    assign secondary_s1[n] = wrap_mask_s1[n] ? wipe_after_s1 & (sec_after_s1 ^ polarity_after_s1) :
        wipe_before_s1 & (sec_before_s1 ^ polarity_before_s1);
  end

  // Stage 2 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= valid_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      code_bits_s2  <= code_bits_s1;
      subcarrier_s2 <= subcarrier_s1;
      secondary_s2  <= secondary_s1;
    end
  end

  // Output registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) replica_valid <= 1'b0;
    else replica_valid <= valid_s2;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) replica <= code_bits_s2 ^ subcarrier_s2 ^ secondary_s2;
  end

endmodule
