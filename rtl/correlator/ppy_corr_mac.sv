// Tap multiply and group adder trees
//
// Each tap flips the sign of the wiped samples where its replica bit is 1.
// The eight products are summed twice, once over the samples before the
// group's code epoch and once over the samples from it on, and the two sums
// are added for the whole group. The trees take two pipeline stages, and the
// second runs every clock because only valid groups are ever accumulated.
module ppy_corr_mac
  import ppy_pkg::*;
  import ppy_corr_pkg::*;
(
    input logic core_clk,

    input logic                                                     sum_valid,
    input logic signed [SAMPLES_PER_WORD-1:0][         WIPED_W-1:0] wiped_i,
    input logic signed [SAMPLES_PER_WORD-1:0][         WIPED_W-1:0] wiped_q,
    input logic        [        NUM_TAPS-1:0][SAMPLES_PER_WORD-1:0] tap_bits,
    input logic        [SAMPLES_PER_WORD-1:0]                       after_epoch,

    output group_sum_t [NUM_TAPS-1:0][1:0] group_sums
);

  localparam int PAIRS = SAMPLES_PER_WORD / 2;
  localparam int PAIR_W = WIPED_W + 2;

  logic [NUM_TAPS-1:0][1:0][PAIRS-1:0][PAIR_W-1:0] leading_pairs;
  logic [NUM_TAPS-1:0][1:0][PAIRS-1:0][PAIR_W-1:0] trailing_pairs;

  // Sign flip and first tree level
  always_ff @(posedge core_clk) begin
    if (sum_valid) begin
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        for (int part = 0; part < 2; part++) begin
          logic signed [SAMPLES_PER_WORD-1:0][PAIR_W-1:0] product;
          for (int n = 0; n < SAMPLES_PER_WORD; n++) begin
            logic signed [PAIR_W-1:0] value;
            value = (part == 0) ? PAIR_W'($signed(wiped_i[n])) : PAIR_W'($signed(wiped_q[n]));
            product[n] = tap_bits[tap][n] ? -value : value;
          end
          for (int pair = 0; pair < PAIRS; pair++) begin
            logic signed [PAIR_W-1:0] low;
            logic signed [PAIR_W-1:0] high;
            low  = $signed(product[2*pair]);
            high = $signed(product[2*pair+1]);
            leading_pairs[tap][part][pair] <= (after_epoch[2*pair] ? '0 : low) +
                (after_epoch[2*pair+1] ? '0 : high);
            trailing_pairs[tap][part][pair] <= (after_epoch[2*pair] ? low : '0) +
                (after_epoch[2*pair+1] ? high : '0);
          end
        end
      end
    end
  end

  // Remaining levels and the group total
  function automatic logic signed [GROUP_SUM_W-1:0] pair_tree(logic [PAIRS-1:0][PAIR_W-1:0] pairs);
    logic signed [GROUP_SUM_W-1:0] low;
    logic signed [GROUP_SUM_W-1:0] high;
    low  = GROUP_SUM_W'($signed(pairs[0])) + GROUP_SUM_W'($signed(pairs[1]));
    high = GROUP_SUM_W'($signed(pairs[2])) + GROUP_SUM_W'($signed(pairs[3]));
    return low + high;
  endfunction

  always_ff @(posedge core_clk) begin
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [GROUP_SUM_W-1:0] leading;
        logic signed [GROUP_SUM_W-1:0] trailing;
        leading  = pair_tree(leading_pairs[tap][part]);
        trailing = pair_tree(trailing_pairs[tap][part]);
        group_sums[tap][part].leading <= leading;
        group_sums[tap][part].trailing <= trailing;
        group_sums[tap][part].total <= leading + trailing;
      end
    end
  end

endmodule
