// Tap multiply and group adder trees
//
// A tap adds (1 - 2e) x over the group, where x is the wiped value and e its
// negate bit xor the replica bit. We write that as W - 2M, with W the plain
// sum of the group (shared by all taps) and M the sum of the values whose e
// is 1, so each tap only needs a masked sum and no negation. The part before
// the group's code epoch is formed the same way from the leading samples, and
// the part from the epoch on is the difference. The first stage adds the
// masked pairs into halves and the second finishes the sums.
module ppy_corr_mac
  import ppy_pkg::*;
  import ppy_corr_pkg::*;
(
    input logic core_clk,

    input logic                                                     sum_valid,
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
  localparam int HALF_W = WIPED_W + 2;

  // Sum of a pair with each value kept where its mask bit is set
  function automatic logic signed [PAIR_W-1:0] masked_pair(logic signed [WIPED_W-1:0] low,
                                                           logic signed [WIPED_W-1:0] high,
                                                           logic signed [PAIR_W-1:0] both,
                                                           logic [1:0] keep);
    case (keep)
      2'b00:   return '0;
      2'b01:   return PAIR_W'(low);
      2'b10:   return PAIR_W'(high);
      default: return both;
    endcase
  endfunction

  // Halves of the plain and masked sums, whole group and leading samples
  logic [1:0][1:0][HALF_W-1:0] whole_halves;
  logic [1:0][1:0][HALF_W-1:0] whole_leading_halves;
  logic [NUM_TAPS-1:0][1:0][1:0][HALF_W-1:0] masked_halves;
  logic [NUM_TAPS-1:0][1:0][1:0][HALF_W-1:0] masked_leading_halves;

  always_ff @(posedge core_clk) begin
    if (sum_valid) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [SAMPLES_PER_WORD-1:0][WIPED_W-1:0] value;
        logic [SAMPLES_PER_WORD-1:0] negate;
        logic signed [PAIRS-1:0][PAIR_W-1:0] pair_sum;
        logic signed [PAIRS-1:0][PAIR_W-1:0] leading;

        value  = (part == 0) ? wiped_i : wiped_q;
        negate = (part == 0) ? negate_i : negate_q;

        for (int pair = 0; pair < PAIRS; pair++) begin
          pair_sum[pair] = PAIR_W'($signed(value[2*pair])) + PAIR_W'($signed(value[2*pair+1]));
          leading[pair] = masked_pair(value[2*pair], value[2*pair+1], pair_sum[pair],
                                      ~after_epoch[2*pair+:2]);
        end
        for (int half = 0; half < 2; half++) begin
          whole_halves[part][half] <= HALF_W'($signed(pair_sum[2*half])) +
              HALF_W'($signed(pair_sum[2*half+1]));
          whole_leading_halves[part][half] <= HALF_W'($signed(leading[2*half])) +
              HALF_W'($signed(leading[2*half+1]));
        end

        for (int tap = 0; tap < NUM_TAPS; tap++) begin
          logic [SAMPLES_PER_WORD-1:0] flip;
          logic signed [PAIRS-1:0][PAIR_W-1:0] masked;
          logic signed [PAIRS-1:0][PAIR_W-1:0] masked_leading;
          flip = tap_bits[tap] ^ negate;
          for (int pair = 0; pair < PAIRS; pair++) begin
            masked[pair] = masked_pair(value[2*pair], value[2*pair+1], pair_sum[pair],
                                       flip[2*pair+:2]);
            masked_leading[pair] = masked_pair(value[2*pair], value[2*pair+1], pair_sum[pair],
                                               flip[2*pair+:2] & ~after_epoch[2*pair+:2]);
          end
          for (int half = 0; half < 2; half++) begin
            masked_halves[tap][part][half] <=
                HALF_W'($signed(masked[2*half])) + HALF_W'($signed(masked[2*half+1]));
            masked_leading_halves[tap][part][half] <=
                HALF_W'($signed(masked_leading[2*half])) +
                HALF_W'($signed(masked_leading[2*half+1]));
          end
        end
      end
    end
  end

  // Group sums as W - 2M. Every sum fits GROUP_SUM_W bits, so the adds can
  // wrap at that width.
  function automatic logic signed [GROUP_SUM_W-1:0] halves_sum(logic [1:0][HALF_W-1:0] halves);
    return GROUP_SUM_W'($signed(halves[0])) + GROUP_SUM_W'($signed(halves[1]));
  endfunction

  always_ff @(posedge core_clk) begin
    for (int part = 0; part < 2; part++) begin
      logic signed [GROUP_SUM_W-1:0] whole;
      logic signed [GROUP_SUM_W-1:0] whole_leading;
      whole = halves_sum(whole_halves[part]);
      whole_leading = halves_sum(whole_leading_halves[part]);
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        logic signed [GROUP_SUM_W-1:0] total;
        logic signed [GROUP_SUM_W-1:0] leading;
        total = whole - (halves_sum(masked_halves[tap][part]) << 1);
        leading = whole_leading - (halves_sum(masked_leading_halves[tap][part]) << 1);
        group_sums[tap][part].total <= total;
        group_sums[tap][part].leading <= leading;
        group_sums[tap][part].trailing <= total - leading;
      end
    end
  end

endmodule
