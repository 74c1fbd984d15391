// Tap multiply and group adder trees
//
// A tap adds (1 - 2e) x over the group, where x is the wiped value and e its
// negate bit xor the replica bit. We write that as W - 2M, with W the plain
// sum of the group (shared by all taps) and M the sum of the values whose e
// is 1, so a tap needs no negation and each pair of samples adds one of four
// shared values. The part before the group's code epoch is formed the same
// way from the leading samples, and the part from the epoch on is the
// difference. The first stage holds the shared values and the second picks
// and adds the pair terms of every tap.
module ppy_corr_mac
  import ppy_pkg::*;
  import ppy_corr_pkg::*;
(
    input logic core_clk,

    input logic signed [SAMPLES_PER_WORD-1:0][         WIPED_W-1:0] wiped_i,
    input logic signed [SAMPLES_PER_WORD-1:0][         WIPED_W-1:0] wiped_q,
    input logic        [SAMPLES_PER_WORD-1:0]                       negate_i,
    input logic        [SAMPLES_PER_WORD-1:0]                       negate_q,
    input logic        [        NUM_TAPS-1:0][SAMPLES_PER_WORD-1:0] tap_bits,
    input logic        [SAMPLES_PER_WORD-1:0]                       after_epoch,

    output group_sum_t [NUM_TAPS-1:0][1:0] group_sums
);

  localparam int PAIRS = SAMPLES_PER_WORD / 2;
  localparam int PAIR_W = WIPED_W + 1;

  // Sum of a pair with each value kept where its mask bit is set, widened
  function automatic logic signed [GROUP_SUM_W-1:0] masked_pair(logic signed [WIPED_W-1:0] low,
                                                                logic signed [WIPED_W-1:0] high,
                                                                logic signed [PAIR_W-1:0] both,
                                                                logic [1:0] keep);
    case (keep)
      2'b00:   return '0;
      2'b01:   return GROUP_SUM_W'(low);
      2'b10:   return GROUP_SUM_W'(high);
      default: return GROUP_SUM_W'(both);
    endcase
  endfunction

  // Shared values of the group. Like the wipe, the stages load every clock.
  logic signed [1:0][SAMPLES_PER_WORD-1:0][WIPED_W-1:0] values;
  logic signed [1:0][PAIRS-1:0][PAIR_W-1:0] pair_sums;
  logic signed [1:0][GROUP_SUM_W-1:0] whole;
  logic signed [1:0][GROUP_SUM_W-1:0] whole_leading;
  logic [1:0][SAMPLES_PER_WORD-1:0] negates;
  logic [NUM_TAPS-1:0][SAMPLES_PER_WORD-1:0] taps;
  logic [SAMPLES_PER_WORD-1:0] leading_mask;

  always_ff @(posedge core_clk) begin
    for (int part = 0; part < 2; part++) begin
      logic signed [SAMPLES_PER_WORD-1:0][WIPED_W-1:0] value;
      logic signed [PAIRS-1:0][PAIR_W-1:0] pair_sum;
      logic signed [GROUP_SUM_W-1:0] sum;
      logic signed [GROUP_SUM_W-1:0] leading;

      value = (part == 0) ? wiped_i : wiped_q;
      sum = '0;
      leading = '0;
      for (int pair = 0; pair < PAIRS; pair++) begin
        pair_sum[pair] = PAIR_W'($signed(value[2*pair])) + PAIR_W'($signed(value[2*pair+1]));
        sum = sum + GROUP_SUM_W'($signed(pair_sum[pair]));
        leading = leading + masked_pair(value[2*pair], value[2*pair+1], pair_sum[pair],
                                        ~after_epoch[2*pair+:2]);
      end
      values[part] <= value;
      pair_sums[part] <= pair_sum;
      whole[part] <= sum;
      whole_leading[part] <= leading;
    end
    negates <= {negate_q, negate_i};
    taps <= tap_bits;
    leading_mask <= ~after_epoch;
  end

  // Group sums as W - 2M. Every sum fits GROUP_SUM_W bits, so the adds can
  // wrap at that width.
  always_ff @(posedge core_clk) begin
    for (int part = 0; part < 2; part++) begin
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        logic [SAMPLES_PER_WORD-1:0] flip;
        logic signed [PAIRS-1:0][GROUP_SUM_W-1:0] masked;
        logic signed [PAIRS-1:0][GROUP_SUM_W-1:0] masked_leading;
        logic signed [GROUP_SUM_W-1:0] total;
        logic signed [GROUP_SUM_W-1:0] leading;

        flip = taps[tap] ^ negates[part];
        for (int pair = 0; pair < PAIRS; pair++) begin
          masked[pair] = masked_pair(values[part][2*pair], values[part][2*pair+1],
                                     pair_sums[part][pair], flip[2*pair+:2]);
          masked_leading[pair] = masked_pair(values[part][2*pair], values[part][2*pair+1],
                                             pair_sums[part][pair],
                                             flip[2*pair+:2] & leading_mask[2*pair+:2]);
        end
        total = whole[part] - ((masked[0] + masked[1] + masked[2] + masked[3]) << 1);
        leading = whole_leading[part] - ((masked_leading[0] + masked_leading[1] +
                                          masked_leading[2] + masked_leading[3]) << 1);
        group_sums[tap][part].total <= total;
        group_sums[tap][part].leading <= leading;
        group_sums[tap][part].trailing <= total - leading;
      end
    end
  end

endmodule
