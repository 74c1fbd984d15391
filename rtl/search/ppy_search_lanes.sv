// Lane array: carrier wipe, replica registers, coherent sums and unload
//
// Each replayed sample is wiped at the carrier of its segment and reaches the
// lanes through one register per segment, so no driver sees more than
// NUM_LANES / 16 lanes. Lane l adds replica stage l times the wiped sample.
// The replica register is one chain in a main pass and splits into chains of
// whole segments, each fed by one of the replica streams, in sideband mode
// and in the post-passes. At the end of a coherent interval every lane copies its sums into a
// capture chain in one clock, and the chain then shifts out one lane a clock
// for the power unit. The active replica register takes the shadow at a pass
// boundary, so passes run back to back.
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
  localparam int PRODUCT_W = REPLICA_W + WIPED_W;
  localparam int LANE_W = $clog2(NUM_LANES);

  typedef struct packed {
    logic                           interval_first;
    logic                           interval_last;
    logic [TAG_W-1:0]               tag;
    logic signed [SNAP_LEVEL_W-1:0] i;
    logic signed [SNAP_LEVEL_W-1:0] q;
  } sample_stage_t;

  typedef struct packed {
    logic                        interval_first;
    logic [TAG_W-1:0]            tag;
    logic signed [WIPED_W-1:0]   wiped_i;
    logic signed [WIPED_W-1:0]   wiped_q;
    logic signed [REPLICA_W-1:0] replica;
    logic signed [REPLICA_W-1:0] shadow_value;
  } segment_stage_t;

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

  logic shadow_shift_q;
  logic signed [REPLICA_W-1:0] shadow_value_q[NUM_STREAMS];
  logic [NUM_SEGMENTS-2:0] chain_top;

  segment_stage_t segment_q[NUM_SEGMENTS];
  logic [NUM_SEGMENTS-1:0] segment_valid_q;
  logic [NUM_SEGMENTS-1:0] segment_swap_q;
  logic [NUM_SEGMENTS-1:0] segment_last_q;
  logic [NUM_SEGMENTS-1:0] segment_shadow_shift_q;
  logic [NUM_SEGMENTS-1:0] add_valid_q;
  logic [NUM_SEGMENTS-1:0] add_first_q;
  logic [NUM_SEGMENTS-1:0] add_last_q;
  logic [TAG_W-1:0] add_tag_q;

  // Lane registers are packed arrays, so synthesis keeps them as flops rather
  // than inferring memories over the flow's size limit.
  typedef logic signed [REPLICA_W-1:0] replica_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [COHERENT_W-1:0] coherent_t;
  replica_t [NUM_LANES-1:0] active_q;
  replica_t [NUM_LANES-1:0] shadow_q;
  product_t [NUM_LANES-1:0] product_i_q;
  product_t [NUM_LANES-1:0] product_q_q;
  coherent_t [NUM_LANES-1:0] sum_i_q;
  coherent_t [NUM_LANES-1:0] sum_q_q;
  coherent_t [NUM_LANES-1:0] capture_i_q;
  coherent_t [NUM_LANES-1:0] capture_q_q;
  logic [LANE_W:0] unload_left_q[NUM_SEGMENTS];
  logic [TAG_W-1:0] unload_tag_q;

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
    assign stream = 2'(segment >> split.stream_log);
    if (segment < NUM_SEGMENTS - 1) begin : g_chain_top
      assign chain_top[segment] = ((segment + 1) & ((1 << split.chain_log) - 1)) == 0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        segment_valid_q[segment] <= 1'b0;
        segment_swap_q[segment] <= 1'b0;
        segment_last_q[segment] <= 1'b0;
        segment_shadow_shift_q[segment] <= 1'b0;
        add_valid_q[segment] <= 1'b0;
        add_last_q[segment] <= 1'b0;
        unload_left_q[segment] <= '0;
      end else begin
        segment_valid_q[segment] <= stage2_valid_q && !flush;
        segment_swap_q[segment] <= stage1_pass_first_q && !flush;
        segment_last_q[segment] <= stage2_valid_q && stage2_interval_last_q && !flush;
        segment_shadow_shift_q[segment] <= shadow_shift_q && !flush;
        add_valid_q[segment] <= segment_valid_q[segment] && !flush;
        add_last_q[segment] <= segment_last_q[segment] && !flush;
        if (flush) unload_left_q[segment] <= '0;
        else if (add_last_q[segment]) unload_left_q[segment] <= (LANE_W + 1)'(NUM_LANES);
        else if (unload_left_q[segment] != '0)
          unload_left_q[segment] <= unload_left_q[segment] - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      segment_q[segment].interval_first <= stage2_interval_first_q;
      segment_q[segment].tag <= stage2_tag_q;
      segment_q[segment].wiped_i <= wiped_i_q[segment];
      segment_q[segment].wiped_q <= wiped_q_q[segment];
      segment_q[segment].replica <= stage2_replica_q[stream];
      segment_q[segment].shadow_value <= shadow_value_q[stream];
      add_first_q[segment] <= segment_q[segment].interval_first;
    end

    for (genvar offset = 0; offset < SEGMENT_LANES; offset++) begin : g_lane
      localparam int LANE = segment * SEGMENT_LANES + offset;
      logic signed [ REPLICA_W-1:0] active_in;
      logic signed [ REPLICA_W-1:0] shadow_in;
      logic signed [COHERENT_W-1:0] product_i;
      logic signed [COHERENT_W-1:0] product_q;
      logic signed [ PRODUCT_W-1:0] replica_wide;
      logic signed [COHERENT_W-1:0] total_i;
      logic signed [COHERENT_W-1:0] total_q;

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

      // Products, then the coherent sums one clock later
      assign replica_wide = PRODUCT_W'(active_q[LANE]);

      always_ff @(posedge clk) begin
        if (segment_valid_q[segment]) begin
          product_i_q[LANE] <= replica_wide * PRODUCT_W'(segment_q[segment].wiped_i);
          product_q_q[LANE] <= replica_wide * PRODUCT_W'(segment_q[segment].wiped_q);
        end
      end

      assign product_i = COHERENT_W'(product_i_q[LANE]);
      assign product_q = COHERENT_W'(product_q_q[LANE]);
      assign total_i   = add_first_q[segment] ? product_i : sum_i_q[LANE] + product_i;
      assign total_q   = add_first_q[segment] ? product_q : sum_q_q[LANE] + product_q;

      always_ff @(posedge clk) begin
        if (add_valid_q[segment]) begin
          sum_i_q[LANE] <= total_i;
          sum_q_q[LANE] <= total_q;
        end
        if (add_last_q[segment]) begin
          capture_i_q[LANE] <= total_i;
          capture_q_q[LANE] <= total_q;
        end else if (unload_left_q[segment] != '0) begin
          capture_i_q[LANE] <= (LANE == NUM_LANES - 1) ? '0 : capture_i_q[(LANE+1)%NUM_LANES];
          capture_q_q[LANE] <= (LANE == NUM_LANES - 1) ? '0 : capture_q_q[(LANE+1)%NUM_LANES];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    add_tag_q <= segment_q[0].tag;
    if (add_last_q[0]) unload_tag_q <= add_tag_q;
  end

  assign unload_valid = unload_left_q[0] != '0;
  assign unload_lane = LANE_W'(NUM_LANES - 32'(unload_left_q[0]));
  assign unload_tag = unload_tag_q;
  assign unload_i = capture_i_q[0];
  assign unload_q = capture_q_q[0];

endmodule
