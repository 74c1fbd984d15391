// Lane array: carrier wipe, replica registers, coherent sums and unload
//
// Each replayed sample is wiped at the carrier of its half of the array and
// reaches the lanes through one register per segment, so no driver sees more
// than NUM_LANES / 16 lanes. Lane l adds replica stage l times the wiped
// sample. At the end of a coherent interval every lane copies its sums into a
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
    input logic sideband,

    // Replay stream, one sample a clock
    input logic                           sample_valid,
    input logic                           pass_first,
    input logic                           interval_first,
    input logic                           interval_last,
    input logic        [       TAG_W-1:0] interval_tag,
    input logic signed [SNAP_LEVEL_W-1:0] sample_i,
    input logic signed [SNAP_LEVEL_W-1:0] sample_q,
    input logic        [      FREQ_W-1:0] carrier_low,
    input logic        [      FREQ_W-1:0] carrier_high,
    input logic signed [   REPLICA_W-1:0] replica_top,

    // Shadow fill
    input logic                        shadow_shift,
    input logic signed [REPLICA_W-1:0] shadow_value,

    // Unload to the power unit
    output logic                                unload_valid,
    output logic        [$clog2(NUM_LANES)-1:0] unload_lane,
    output logic        [            TAG_W-1:0] unload_tag,
    output logic signed [       COHERENT_W-1:0] unload_i,
    output logic signed [       COHERENT_W-1:0] unload_q
);

  localparam int HALVES = 2;
  localparam int SEGMENT_LANES = NUM_LANES / NUM_SEGMENTS;
  localparam int HALF_LANES = NUM_LANES / 2;
  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int TRIG_VALUE_W = 6;

  typedef struct packed {
    logic                           interval_first;
    logic                           interval_last;
    logic [TAG_W-1:0]               tag;
    logic signed [SNAP_LEVEL_W-1:0] i;
    logic signed [SNAP_LEVEL_W-1:0] q;
    logic signed [REPLICA_W-1:0]    replica;
  } sample_stage_t;

  typedef struct packed {
    logic                        interval_first;
    logic [TAG_W-1:0]            tag;
    logic signed [WIPED_W-1:0]   wiped_i;
    logic signed [WIPED_W-1:0]   wiped_q;
    logic signed [REPLICA_W-1:0] replica;
    logic signed [REPLICA_W-1:0] shadow_value;
  } segment_stage_t;

  function automatic logic signed [TRIG_VALUE_W-1:0] cos_lookup(logic [4:0] index);
    case (index)
      5'd0, 5'd31: return 6'sd16;
      5'd1, 5'd30: return 6'sd15;
      5'd2, 5'd29: return 6'sd14;
      5'd3, 5'd28: return 6'sd12;
      5'd4, 5'd27: return 6'sd10;
      5'd5, 5'd26: return 6'sd8;
      5'd6, 5'd25: return 6'sd5;
      5'd7, 5'd24: return 6'sd2;
      5'd8, 5'd23: return -6'sd2;
      5'd9, 5'd22: return -6'sd5;
      5'd10, 5'd21: return -6'sd8;
      5'd11, 5'd20: return -6'sd10;
      5'd12, 5'd19: return -6'sd12;
      5'd13, 5'd18: return -6'sd14;
      5'd14, 5'd17: return -6'sd15;
      default: return -6'sd16;
    endcase
  endfunction

  // sin(x) = cos(x - pi/2), a quarter turn is 8 table steps
  function automatic logic signed [TRIG_VALUE_W-1:0] sin_lookup(logic [4:0] index);
    return cos_lookup(index - 5'd8);
  endfunction

  sample_stage_t stage1_q;
  logic stage1_valid_q;
  logic stage1_pass_first_q;
  logic [FREQ_W-1:0] phase_q[HALVES];
  logic [FREQ_W-1:0] phase_next[HALVES];
  logic [FREQ_W-1:0] carrier[HALVES];

  logic stage2_valid_q;
  logic stage2_interval_first_q;
  logic stage2_interval_last_q;
  logic [TAG_W-1:0] stage2_tag_q;
  logic signed [REPLICA_W-1:0] stage2_replica_q;
  logic signed [WIPED_W-1:0] wiped_i_q[HALVES];
  logic signed [WIPED_W-1:0] wiped_q_q[HALVES];

  logic shadow_shift_q;
  logic signed [REPLICA_W-1:0] shadow_value_q;

  segment_stage_t segment_q[NUM_SEGMENTS];
  logic [NUM_SEGMENTS-1:0] segment_valid_q;
  logic [NUM_SEGMENTS-1:0] segment_swap_q;
  logic [NUM_SEGMENTS-1:0] segment_last_q;
  logic [NUM_SEGMENTS-1:0] segment_shadow_shift_q;

  logic signed [REPLICA_W-1:0] active_q[NUM_LANES];
  logic signed [REPLICA_W-1:0] shadow_q[NUM_LANES];
  logic signed [COHERENT_W-1:0] sum_i_q[NUM_LANES];
  logic signed [COHERENT_W-1:0] sum_q_q[NUM_LANES];
  logic signed [COHERENT_W-1:0] capture_i_q[NUM_LANES];
  logic signed [COHERENT_W-1:0] capture_q_q[NUM_LANES];
  logic [LANE_W:0] unload_left_q[NUM_SEGMENTS];
  logic [TAG_W-1:0] unload_tag_q;

  assign carrier[0] = carrier_low;
  assign carrier[1] = sideband ? carrier_high : carrier_low;

  // Carrier phase is 0 at the first sample of every pass
  for (genvar half = 0; half < HALVES; half++) begin : g_phase
    assign phase_next[half] = pass_first ? '0 : phase_q[half] + carrier[half];

    always_ff @(posedge clk) begin
      if (sample_valid) phase_q[half] <= phase_next[half];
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
    stage1_q.replica <= replica_top;
  end

  // Stage 2, wipe
  for (genvar half = 0; half < HALVES; half++) begin : g_wipe
    logic [4:0] index;
    logic signed [WIPED_W-1:0] cos_value;
    logic signed [WIPED_W-1:0] sin_value;
    logic signed [WIPED_W-1:0] level_i;
    logic signed [WIPED_W-1:0] level_q;
    assign index = phase_q[half][FREQ_W-1-:5];
    assign cos_value = WIPED_W'(cos_lookup(index));
    assign sin_value = WIPED_W'(sin_lookup(index));
    assign level_i = WIPED_W'(stage1_q.i);
    assign level_q = WIPED_W'(stage1_q.q);

    always_ff @(posedge clk) begin
      wiped_i_q[half] <= level_i * cos_value + level_q * sin_value;
      wiped_q_q[half] <= level_q * cos_value - level_i * sin_value;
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
    stage2_replica_q <= stage1_q.replica;
    shadow_value_q <= shadow_value;
  end

  // Segment broadcast registers. The swap flag marks that the next sample
  // opens a pass, so the active register loads the shadow after this one.
  for (genvar segment = 0; segment < NUM_SEGMENTS; segment++) begin : g_segment
    localparam int HALF = (segment >= NUM_SEGMENTS / 2) ? 1 : 0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        segment_valid_q[segment] <= 1'b0;
        segment_swap_q[segment] <= 1'b0;
        segment_last_q[segment] <= 1'b0;
        segment_shadow_shift_q[segment] <= 1'b0;
        unload_left_q[segment] <= '0;
      end else begin
        segment_valid_q[segment] <= stage2_valid_q && !flush;
        segment_swap_q[segment] <= stage1_pass_first_q && !flush;
        segment_last_q[segment] <= stage2_valid_q && stage2_interval_last_q && !flush;
        segment_shadow_shift_q[segment] <= shadow_shift_q && !flush;
        if (flush) unload_left_q[segment] <= '0;
        else if (segment_last_q[segment]) unload_left_q[segment] <= (LANE_W + 1)'(NUM_LANES);
        else if (unload_left_q[segment] != '0)
          unload_left_q[segment] <= unload_left_q[segment] - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      segment_q[segment].interval_first <= stage2_interval_first_q;
      segment_q[segment].tag <= stage2_tag_q;
      segment_q[segment].wiped_i <= wiped_i_q[HALF];
      segment_q[segment].wiped_q <= wiped_q_q[HALF];
      segment_q[segment].replica <= stage2_replica_q;
      segment_q[segment].shadow_value <= shadow_value_q;
    end

    for (genvar offset = 0; offset < SEGMENT_LANES; offset++) begin : g_lane
      localparam int LANE = segment * SEGMENT_LANES + offset;
      localparam bit CHAIN_TOP = (LANE == NUM_LANES - 1) || (LANE == HALF_LANES - 1);
      logic signed [ REPLICA_W-1:0] active_in;
      logic signed [ REPLICA_W-1:0] shadow_in;
      logic signed [COHERENT_W-1:0] product_i;
      logic signed [COHERENT_W-1:0] product_q;
      logic signed [COHERENT_W-1:0] total_i;
      logic signed [COHERENT_W-1:0] total_q;

      // Replica chains, split into halves in sideband mode
      if (LANE == NUM_LANES - 1) begin : g_top
        assign active_in = segment_q[segment].replica;
        assign shadow_in = segment_q[segment].shadow_value;
      end else if (CHAIN_TOP) begin : g_half_top
        assign active_in = sideband ? segment_q[segment].replica : active_q[LANE+1];
        assign shadow_in = sideband ? segment_q[segment].shadow_value : shadow_q[LANE+1];
      end else begin : g_chain
        assign active_in = active_q[LANE+1];
        assign shadow_in = shadow_q[LANE+1];
      end

      always_ff @(posedge clk) begin
        if (segment_swap_q[segment]) active_q[LANE] <= shadow_q[LANE];
        else if (segment_valid_q[segment]) active_q[LANE] <= active_in;
        if (segment_shadow_shift_q[segment]) shadow_q[LANE] <= shadow_in;
      end

      // Coherent sums
      logic signed [COHERENT_W-1:0] replica_wide;
      assign replica_wide = COHERENT_W'(active_q[LANE]);
      assign product_i = replica_wide * COHERENT_W'(segment_q[segment].wiped_i);
      assign product_q = replica_wide * COHERENT_W'(segment_q[segment].wiped_q);
      assign total_i = segment_q[segment].interval_first ? product_i : sum_i_q[LANE] + product_i;
      assign total_q = segment_q[segment].interval_first ? product_q : sum_q_q[LANE] + product_q;

      always_ff @(posedge clk) begin
        if (segment_valid_q[segment]) begin
          sum_i_q[LANE] <= total_i;
          sum_q_q[LANE] <= total_q;
        end
        if (segment_last_q[segment]) begin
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
    if (segment_last_q[0]) unload_tag_q <= segment_q[0].tag;
  end

  assign unload_valid = unload_left_q[0] != '0;
  assign unload_lane = LANE_W'(NUM_LANES - 32'(unload_left_q[0]));
  assign unload_tag = unload_tag_q;
  assign unload_i = capture_i_q[0];
  assign unload_q = capture_q_q[0];

endmodule
