// Tap multiply and group adder trees
//
// A tap adds (1 - 2e) x over the group, where x is the wiped value and e its
// negate bit xor the replica bit. We write that as W - 2M, with W the plain
// sum of the group (shared by all taps) and M the sum of the values whose e
// is 1, so a tap needs no negation and each pair of samples adds one of four
// shared values. M is summed pair by pair, so its running sums also give the
// part of M before the group's code epoch, and only a pair split by the epoch
// needs a correction, which is shared too. The first stage holds the shared
// values and the second the total and leading sums of every tap.
module ppy_corr_mac
  import ppy_pkg::*;
  import ppy_corr_pkg::*;
(
    input logic core_clk,
    input logic enable,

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

  // The adds of both stages chain through ripple-carry sums, which map to
  // fewer cells than the flow's parallel-prefix adders and still fit the
  // clock, because each add's carry starts as soon as the previous add's
  // low bits settle.
  function automatic logic signed [GROUP_SUM_W-1:0] add(logic signed [GROUP_SUM_W-1:0] a,
                                                        logic signed [GROUP_SUM_W-1:0] b);
    return GROUP_SUM_W'(ripple_sum(RIPPLE_W'(a), RIPPLE_W'(b), 1'b0));
  endfunction

  function automatic logic signed [GROUP_SUM_W-1:0] subtract(logic signed [GROUP_SUM_W-1:0] a,
                                                             logic signed [GROUP_SUM_W-1:0] b);
    return GROUP_SUM_W'(ripple_sum(RIPPLE_W'(a), ~RIPPLE_W'(b), 1'b1));
  endfunction

  // Epoch split of the group: the pairs wholly before the epoch, and the
  // first sample of the pair that the epoch splits (an odd position)
  logic [PAIRS-1:0] split_pair;
  logic             split_odd;

  always_comb begin
    split_pair = '0;
    split_odd  = 1'b0;
    for (int n = 1; n < SAMPLES_PER_WORD; n++) begin
      if (after_epoch[n] && !after_epoch[n-1]) begin
        split_pair[n/2] = 1'b1;
        split_odd = n % 2 == 1;
      end
    end
  end

  // Both stages load on every clock of a slot's groups, behind the same kind
  // of clock gate as the wipe
  logic datapath_clk;

  ppy_clock_gate u_gate (
      .clk        (core_clk),
      .enable     (enable),
      .test_enable(1'b0),
      .gated_clk  (datapath_clk)
  );

  // Shared values of the group
  logic signed [1:0][SAMPLES_PER_WORD-1:0][WIPED_W-1:0] values;
  logic signed [1:0][PAIRS-1:0][PAIR_W-1:0] pair_sums;
  logic signed [1:0][GROUP_SUM_W-1:0] whole;
  logic signed [1:0][GROUP_SUM_W-1:0] whole_leading;
  logic signed [1:0][GROUP_SUM_W-1:0] whole_leading_split;
  logic [1:0][SAMPLES_PER_WORD-1:0] negates;
  logic [NUM_TAPS-1:0][SAMPLES_PER_WORD-1:0] taps;
  logic [PAIRS-1:0] leading_pair;
  logic leading_odd;

  always_ff @(posedge datapath_clk) begin
    for (int part = 0; part < 2; part++) begin
      logic signed [SAMPLES_PER_WORD-1:0][WIPED_W-1:0] value;
      logic signed [PAIRS-1:0][PAIR_W-1:0] pair_sum;
      logic signed [GROUP_SUM_W-1:0] sum;
      logic signed [GROUP_SUM_W-1:0] leading;
      logic signed [WIPED_W-1:0] split_value;

      value = (part == 0) ? wiped_i : wiped_q;
      sum = '0;
      leading = '0;
      split_value = '0;
      for (int pair = 0; pair < PAIRS; pair++) begin
        pair_sum[pair] = PAIR_W'(add(GROUP_SUM_W'($signed(value[2*pair])),
                                     GROUP_SUM_W'($signed(value[2*pair+1]))));
        sum = add(sum, GROUP_SUM_W'($signed(pair_sum[pair])));
        leading = add(leading, masked_pair(value[2*pair], value[2*pair+1], pair_sum[pair],
                                           ~after_epoch[2*pair+:2]));
        if (split_pair[pair]) split_value = value[2*pair];
      end
      values[part] <= value;
      pair_sums[part] <= pair_sum;
      whole[part] <= sum;
      whole_leading[part] <= leading;
      whole_leading_split[part] <= subtract(leading, GROUP_SUM_W'(split_value) <<< 1);
    end
    negates <= {negate_q, negate_i};
    taps <= tap_bits;
    leading_pair <= split_pair;
    leading_odd <= split_odd;
  end

  // Group sums as W - 2M. The leading part of M is the running sum of the
  // pairs before the split pair, plus the split pair's first value where its
  // e is 1, which is taken from the shared W - 2x of the leading part. Every
  // sum fits GROUP_SUM_W bits, so the adds can wrap at that width. In a group
  // without an epoch the leading sum is W and is never used.
  always_ff @(posedge datapath_clk) begin
    for (int part = 0; part < 2; part++) begin
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        logic [SAMPLES_PER_WORD-1:0] flip;
        logic signed [PAIRS-1:0][GROUP_SUM_W-1:0] masked;
        logic signed [PAIRS-1:0][GROUP_SUM_W-1:0] running;
        logic signed [GROUP_SUM_W-1:0] running_leading;
        logic split_flip;

        flip = taps[tap] ^ negates[part];
        for (int pair = 0; pair < PAIRS; pair++) begin
          masked[pair] = masked_pair(values[part][2*pair], values[part][2*pair+1],
                                     pair_sums[part][pair], flip[2*pair+:2]);
        end
        running[0] = '0;
        running[1] = masked[0];
        running[2] = add(masked[0], masked[1]);
        running[3] = add(running[2], masked[2]);

        running_leading = '0;
        split_flip = 1'b0;
        for (int pair = 0; pair < PAIRS; pair++) begin
          if (leading_pair[pair]) begin
            running_leading = running[pair];
            split_flip = flip[2*pair];
          end
        end

        group_sums[tap][part].total <= subtract(whole[part], add(running[3], masked[3]) <<< 1);
        group_sums[tap][part].leading <=
            subtract(leading_odd && split_flip ? whole_leading_split[part] : whole_leading[part],
                     running_leading <<< 1);
      end
    end
  end

endmodule
