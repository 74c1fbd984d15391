// Lane array: carrier wipe, replica registers, coherent sums and unload
//
// Each replayed sample is wiped at the carrier of its segment, and the
// segment register broadcasts the wiped sample and its triple to its lanes.
// A lane keeps its replica value r as v = (r + b) / 2 in 0 to 4, with the
// bias b = 4 for even and 1 for odd values, and adds v times the sample plus
// 512, so no lane multiplies, subtracts or extends a sign. Each segment sums
// its wiped samples plus 1024 / b, and the unload forms 2 x lane sum - b x
// segment sum, which is exactly the coherent sum. At the end of an interval
// every lane copies its sum into a capture chain, which shifts one lane a
// clock out to the power unit.
module ppy_search_lanes
  import ppy_pkg::*;
  import ppy_search_pkg::*;
#(
    parameter int NUM_LANES = 512,
    parameter int TAG_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input lane_split_t split,

    // Replay stream, one sample a clock
    input logic                           sample_valid,
    input logic                           pass_first,
    input logic                           interval_first,
    input logic                           interval_last,
    input logic        [       TAG_W-1:0] interval_tag,
    input logic signed [SNAP_LEVEL_W-1:0] sample_i,
    input logic signed [SNAP_LEVEL_W-1:0] sample_q,
    input logic        [      FREQ_W-1:0] segment_carrier[NUM_SEGMENTS],
    input logic signed [   REPLICA_W-1:0] replica_top    [ NUM_STREAMS],

    // Shadow fill
    input logic                        shadow_shift,
    input logic signed [REPLICA_W-1:0] shadow_value[NUM_STREAMS],

    // Unload to the power unit
    output logic                                unload_valid,
    output logic        [$clog2(NUM_LANES)-1:0] unload_lane,
    output logic        [            TAG_W-1:0] unload_tag,
    output logic signed [       COHERENT_W-1:0] unload_i,
    output logic signed [       COHERENT_W-1:0] unload_q
);

  localparam int SEGMENT_LANES = NUM_LANES / NUM_SEGMENTS;
  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int TRIPLE_W = WIPED_W + 1;
  localparam int ADDEND_W = WIPED_W + 2;

  // The coherent sum is formed from twice the lane sum, so the lane sum only
  // matters modulo 2^(COHERENT_W - 1).
  localparam int LANE_SUM_W = COHERENT_W - 1;

  // Offsets that keep every lane addend positive, and their share of the
  // segment sum for an even and an odd replica value
  localparam int LANE_OFFSET = 1 << (ADDEND_W - 1);
  localparam int SEGMENT_OFFSET_EVEN = 2 * LANE_OFFSET / 4;
  localparam int SEGMENT_OFFSET_ODD = 2 * LANE_OFFSET;
  localparam int SEGMENT_ADDEND_W = $clog2(SEGMENT_OFFSET_ODD) + 2;

  // Replica value as the lanes keep it, 0 to MAX_FOLD
  typedef logic [2:0] lane_code_t;

  typedef struct packed {
    logic                           interval_first;
    logic                           interval_last;
    logic [TAG_W-1:0]               tag;
    logic signed [SNAP_LEVEL_W-1:0] i;
    logic signed [SNAP_LEVEL_W-1:0] q;
  } sample_stage_t;

  // Wiped sample once and three times, zero when no sample is valid
  typedef struct packed {
    logic                       valid;
    logic signed [WIPED_W-1:0]  single_i;
    logic signed [TRIPLE_W-1:0] triple_i;
    logic signed [WIPED_W-1:0]  single_q;
    logic signed [TRIPLE_W-1:0] triple_q;
  } multiples_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    multiples_t       multiples;
    lane_code_t       replica;
    lane_code_t       shadow_value;
  } segment_stage_t;

  // Segment sums of the wiped sample and the bias they take
  typedef struct packed {
    logic                         odd;
    logic signed [COHERENT_W-1:0] i;
    logic signed [COHERENT_W-1:0] q;
  } segment_sum_t;

  sample_stage_t stage1_q;
  logic signed [REPLICA_W-1:0] stage1_replica_q[NUM_STREAMS];
  logic stage1_valid_q;
  logic stage1_pass_first_q;
  logic [FREQ_W-1:0] phase_q[NUM_SEGMENTS];
  logic [FREQ_W-1:0] phase_next[NUM_SEGMENTS];

  logic stage2_valid_q;
  logic stage2_interval_first_q;
  logic stage2_interval_last_q;
  logic [TAG_W-1:0] stage2_tag_q;
  logic signed [REPLICA_W-1:0] stage2_replica_q[NUM_STREAMS];
  logic signed [WIPED_W-1:0] wiped_i_q[NUM_SEGMENTS];
  logic signed [WIPED_W-1:0] wiped_q_q[NUM_SEGMENTS];
  logic [NUM_SEGMENTS-1:0] sum_clear_q;

  logic shadow_shift_q;
  logic signed [REPLICA_W-1:0] shadow_value_q[NUM_STREAMS];
  logic [NUM_SEGMENTS-2:0] chain_top;

  segment_stage_t segment_q[NUM_SEGMENTS];
  logic [NUM_SEGMENTS-1:0] segment_valid_q;
  logic [NUM_SEGMENTS-1:0] segment_swap_q;
  logic [NUM_SEGMENTS-1:0] segment_first_q;
  logic [NUM_SEGMENTS-1:0] segment_last_q;
  logic [NUM_SEGMENTS-1:0] segment_shadow_shift_q;
  logic [NUM_SEGMENTS-1:0] segment_odd_q;
  logic [TAG_W-1:0] add_tag_q;
  segment_sum_t segment_sum_q[NUM_SEGMENTS];
  segment_sum_t segment_total_q[NUM_SEGMENTS];
  logic signed [SEGMENT_ADDEND_W-1:0] segment_addend_i_q[NUM_SEGMENTS];
  logic signed [SEGMENT_ADDEND_W-1:0] segment_addend_q_q[NUM_SEGMENTS];
  logic [NUM_SEGMENTS-1:0] interval_odd_q;

  // Lane registers are packed arrays, so synthesis keeps them as flops rather
  // than inferring memories over the flow's size limit.
  typedef logic [LANE_SUM_W-1:0] lane_sum_t;
  lane_code_t [NUM_LANES-1:0] active_q;
  lane_code_t [NUM_LANES-1:0] shadow_q;
  lane_sum_t [NUM_LANES-1:0] sum_i_q;
  lane_sum_t [NUM_LANES-1:0] sum_q_q;
  lane_sum_t [NUM_LANES-1:0] capture_i_q;
  lane_sum_t [NUM_LANES-1:0] capture_q_q;
  logic unload_start_q;
  logic [LANE_W:0] unload_left_q;
  logic [TAG_W-1:0] unload_tag_q;
  logic [LANE_W-1:0] drain_lane_q;
  logic [SEGMENT_W-1:0] drain_segment;
  segment_sum_t drain_total;
  logic signed [COHERENT_W-1:0] unload_i_q;
  logic signed [COHERENT_W-1:0] unload_q_q;

  // (r + b) / 2 is r / 2 rounded down plus 1 for odd r and plus 2 for even r
  function automatic lane_code_t encode(logic [REPLICA_W-1:0] value);
    return value[REPLICA_W-1:1] + (value[0] ? 3'd1 : 3'd2);
  endfunction

  function automatic logic signed [ADDEND_W-1:0] pick(
      lane_code_t multiple, logic signed [WIPED_W-1:0] single, logic signed [TRIPLE_W-1:0] triple);
    case (multiple)
      3'd1: return ADDEND_W'(single);
      3'd2: return ADDEND_W'(single) <<< 1;
      3'd3: return ADDEND_W'(triple);
      3'd4: return ADDEND_W'(single) <<< 2;
      default: return '0;
    endcase
  endfunction

  // Lane addend plus the offset. Adding half the range of the signed addend only
  // inverts its top bit, and a clock without a sample still adds zero.
  function automatic logic [ADDEND_W-1:0] lift(logic signed [ADDEND_W-1:0] addend, logic valid);
    return {addend[ADDEND_W-1] ^ valid, addend[ADDEND_W-2:0]};
  endfunction

  // Ripple-carry add. The lane has most of a clock for it, and a ripple
  // chain is far smaller than the prefix adder synthesis builds from a plus.
  // Above the addend it is a plain incrementer, because the addend is never
  // negative.
  function automatic lane_sum_t accumulate(lane_sum_t sum, logic [ADDEND_W-1:0] addend);
    lane_sum_t operand;
    lane_sum_t result;
    logic carry;
    operand = LANE_SUM_W'(addend);
    carry   = 1'b0;
    for (int bit_index = 0; bit_index < LANE_SUM_W; bit_index++) begin
      result[bit_index] = sum[bit_index] ^ operand[bit_index] ^ carry;
      carry = (sum[bit_index] & operand[bit_index]) |
          (carry & (sum[bit_index] ^ operand[bit_index]));
    end
    return result;
  endfunction

  // Carrier phase is 0 at the first sample of every pass
  for (genvar segment = 0; segment < NUM_SEGMENTS; segment++) begin : g_phase
    assign phase_next[segment] = pass_first ? '0 : phase_q[segment] + segment_carrier[segment];

    always_ff @(posedge clk) begin
      if (sample_valid) phase_q[segment] <= phase_next[segment];
    end
  end

  // Stage 1, sample and phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
      stage1_pass_first_q <= 1'b0;
    end else begin
      stage1_valid_q <= sample_valid && !flush;
      stage1_pass_first_q <= sample_valid && pass_first && !flush;
    end
  end

  always_ff @(posedge clk) begin
    stage1_q.interval_first <= interval_first;
    stage1_q.interval_last <= interval_last;
    stage1_q.tag <= interval_tag;
    stage1_q.i <= sample_i;
    stage1_q.q <= sample_q;
    stage1_replica_q <= replica_top;
  end

  // Stage 2, wipe
  for (genvar segment = 0; segment < NUM_SEGMENTS; segment++) begin : g_wipe
    logic [TRIG_INDEX_W-1:0] index;
    logic signed [WIPED_W-1:0] cos_value;
    logic signed [WIPED_W-1:0] sin_value;
    logic signed [WIPED_W-1:0] level_i;
    logic signed [WIPED_W-1:0] level_q;
    assign index = phase_q[segment][FREQ_W-1-:TRIG_INDEX_W];
    assign cos_value = WIPED_W'(carrier_cos(index));
    assign sin_value = WIPED_W'(carrier_sin(index));
    assign level_i = WIPED_W'(stage1_q.i);
    assign level_q = WIPED_W'(stage1_q.q);

    always_ff @(posedge clk) begin
      wiped_i_q[segment] <= level_i * cos_value + level_q * sin_value;
      wiped_q_q[segment] <= level_q * cos_value - level_i * sin_value;
    end

    // The lane sums clear as the first sample of an interval enters the
    // segment register, which is the clock of the last add of the interval
    // before, so the first sample adds to zero.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) sum_clear_q[segment] <= 1'b0;
      else sum_clear_q[segment] <= stage1_valid_q && stage1_q.interval_first && !flush;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid_q <= 1'b0;
      shadow_shift_q <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q && !flush;
      shadow_shift_q <= shadow_shift && !flush;
    end
  end

  always_ff @(posedge clk) begin
    stage2_interval_first_q <= stage1_q.interval_first;
    stage2_interval_last_q <= stage1_q.interval_last;
    stage2_tag_q <= stage1_q.tag;
    stage2_replica_q <= stage1_replica_q;
    shadow_value_q <= shadow_value;
  end

  // Segment broadcast registers. The swap flag marks that the next sample
  // opens a pass, so the active register loads the shadow after this one.
  for (genvar segment = 0; segment < NUM_SEGMENTS; segment++) begin : g_segment
    logic [1:0] stream;
    multiples_t multiples;
    logic signed [COHERENT_W-1:0] segment_next_i;
    logic signed [COHERENT_W-1:0] segment_next_q;
    logic signed [SEGMENT_ADDEND_W-1:0] segment_offset;
    assign stream = 2'(segment >> split.stream_log);
    if (segment < NUM_SEGMENTS - 1) begin : g_chain_top
      assign chain_top[segment] = ((segment + 1) & ((1 << split.chain_log) - 1)) == 0;
    end

    // The segment sums add w + 1024 / b. The offset of a sample is taken at
    // the bias of its own clock, which an assertion holds to the bias of the
    // interval.
    assign segment_offset = !stage2_valid_q ? '0 :
        stage2_replica_q[stream][0] ? SEGMENT_ADDEND_W'(SEGMENT_OFFSET_ODD) :
        SEGMENT_ADDEND_W'(SEGMENT_OFFSET_EVEN);

    // Lanes add zero while no sample is valid, so the sums need no enable
    assign multiples = stage2_valid_q ?
        '{
            valid: 1'b1,
            single_i: wiped_i_q[segment],
            triple_i: TRIPLE_W'(wiped_i_q[segment]) + (TRIPLE_W'(wiped_i_q[segment]) <<< 1),
            single_q: wiped_q_q[segment],
            triple_q: TRIPLE_W'(wiped_q_q[segment]) + (TRIPLE_W'(wiped_q_q[segment]) <<< 1)
        }
        : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        segment_valid_q[segment] <= 1'b0;
        segment_swap_q[segment] <= 1'b0;
        segment_first_q[segment] <= 1'b0;
        segment_last_q[segment] <= 1'b0;
        segment_shadow_shift_q[segment] <= 1'b0;
      end else begin
        segment_valid_q[segment] <= stage2_valid_q && !flush;
        segment_swap_q[segment] <= stage1_pass_first_q && !flush;
        segment_first_q[segment] <= stage2_valid_q && stage2_interval_first_q && !flush;
        segment_last_q[segment] <= stage2_valid_q && stage2_interval_last_q && !flush;
        segment_shadow_shift_q[segment] <= shadow_shift_q && !flush;
      end
    end

    always_ff @(posedge clk) begin
      segment_q[segment].tag <= stage2_tag_q;
      segment_q[segment].multiples <= multiples;
      segment_odd_q[segment] <= stage2_replica_q[stream][0];
      segment_addend_i_q[segment] <= SEGMENT_ADDEND_W'(multiples.single_i) + segment_offset;
      segment_addend_q_q[segment] <= SEGMENT_ADDEND_W'(multiples.single_q) + segment_offset;
      segment_q[segment].replica <= encode(stage2_replica_q[stream]);
      segment_q[segment].shadow_value <= encode(shadow_value_q[stream]);
    end

    for (genvar offset = 0; offset < SEGMENT_LANES; offset++) begin : g_lane
      localparam int LANE = segment * SEGMENT_LANES + offset;
      lane_code_t active_in;
      lane_code_t shadow_in;
      logic signed [ADDEND_W-1:0] addend_i;
      logic signed [ADDEND_W-1:0] addend_q;
      lane_sum_t total_i;
      lane_sum_t total_q;

      // Replica chains
      if (LANE == NUM_LANES - 1) begin : g_top
        assign active_in = segment_q[segment].replica;
        assign shadow_in = segment_q[segment].shadow_value;
      end else if (offset == SEGMENT_LANES - 1) begin : g_segment_top
        assign active_in = chain_top[segment] ? segment_q[segment].replica : active_q[LANE+1];
        assign shadow_in = chain_top[segment] ? segment_q[segment].shadow_value : shadow_q[LANE+1];
      end else begin : g_chain
        assign active_in = active_q[LANE+1];
        assign shadow_in = shadow_q[LANE+1];
      end

      always_ff @(posedge clk) begin
        if (segment_swap_q[segment]) active_q[LANE] <= shadow_q[LANE];
        else if (segment_valid_q[segment]) active_q[LANE] <= active_in;
        if (segment_shadow_shift_q[segment]) shadow_q[LANE] <= shadow_in;
      end

      // Lane sums
      assign addend_i = pick(
          active_q[LANE],
          segment_q[segment].multiples.single_i,
          segment_q[segment].multiples.triple_i
      );
      assign addend_q = pick(
          active_q[LANE],
          segment_q[segment].multiples.single_q,
          segment_q[segment].multiples.triple_q
      );
      assign total_i = accumulate(
          sum_i_q[LANE], lift(addend_i, segment_q[segment].multiples.valid)
      );
      assign total_q = accumulate(
          sum_q_q[LANE], lift(addend_q, segment_q[segment].multiples.valid)
      );

      always_ff @(posedge clk) begin
        sum_i_q[LANE] <= sum_clear_q[segment] ? '0 : total_i;
        sum_q_q[LANE] <= sum_clear_q[segment] ? '0 : total_q;
      end

      // Capture chain, loaded with the last sum of an interval and shifted in
      // every clock without a load. Zeros enter at the top lane.
      always_ff @(posedge clk) begin
        if (segment_last_q[segment]) begin
          capture_i_q[LANE] <= total_i;
          capture_q_q[LANE] <= total_q;
        end else begin
          capture_i_q[LANE] <= (LANE == NUM_LANES - 1) ? '0 : capture_i_q[(LANE+1)%NUM_LANES];
          capture_q_q[LANE] <= (LANE == NUM_LANES - 1) ? '0 : capture_q_q[(LANE+1)%NUM_LANES];
        end
      end
    end

    // Segment sums, restarted and captured with the lanes
    assign segment_next_i = (segment_first_q[segment] ? '0 : segment_sum_q[segment].i) +
        COHERENT_W'(segment_addend_i_q[segment]);
    assign segment_next_q = (segment_first_q[segment] ? '0 : segment_sum_q[segment].q) +
        COHERENT_W'(segment_addend_q_q[segment]);

    always_ff @(posedge clk) begin
      segment_sum_q[segment].i <= segment_next_i;
      segment_sum_q[segment].q <= segment_next_q;
      if (segment_first_q[segment]) interval_odd_q[segment] <= segment_odd_q[segment];
      if (segment_last_q[segment]) begin
        segment_total_q[segment] <= '{
            odd: interval_odd_q[segment],
            i: segment_next_i,
            q: segment_next_q
        };
      end
    end
  end

  // Unload. The lane sum leaving the chain is doubled and its segment's sum
  // times the bias taken off, one clock before it goes to the power unit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unload_start_q <= 1'b0;
      unload_left_q  <= '0;
    end else begin
      unload_start_q <= segment_last_q[0] && !flush;
      if (flush) unload_left_q <= '0;
      else if (unload_start_q) unload_left_q <= (LANE_W + 1)'(NUM_LANES);
      else if (unload_left_q != '0) unload_left_q <= unload_left_q - 1'b1;
    end
  end

  assign drain_segment = drain_lane_q[LANE_W-1-:SEGMENT_W];
  assign drain_total   = segment_total_q[drain_segment];

  always_ff @(posedge clk) begin
    drain_lane_q <= segment_last_q[0] ? '0 : drain_lane_q + 1'b1;
    unload_i_q <= {capture_i_q[0], 1'b0} - (drain_total.odd ? drain_total.i : drain_total.i <<< 2);
    unload_q_q <= {capture_q_q[0], 1'b0} - (drain_total.odd ? drain_total.q : drain_total.q <<< 2);
    add_tag_q <= segment_q[0].tag;
    if (unload_start_q) unload_tag_q <= add_tag_q;
  end

  assign unload_valid = unload_left_q != '0;
  assign unload_lane = LANE_W'(NUM_LANES - 32'(unload_left_q));
  assign unload_tag = unload_tag_q;
  assign unload_i = unload_i_q;
  assign unload_q = unload_q_q;

endmodule
