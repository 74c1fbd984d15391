// Pipelined CORDIC shared by the loop discriminators
//
// Eight stages run the 16 iterations in two passes: an operation enters at
// stage 0, runs iterations 0 to 7, then loops back and runs 8 to 15 on the
// same stages. A new operation is refused (busy) in the clock before a
// looped-back one takes stage 0, so the unit accepts up to eight operations
// in any sixteen clocks.
// Vectoring mode returns the angle of (x, y) in 2^-16 cycle and the magnitude
// times the CORDIC gain. The two-quadrant form folds the left half-plane onto
// the right without adding half a cycle, which gives the Costas arctangent.
// Linear mode divides the early-minus-late envelope difference by the sum,
// and the ratio form divides two unsigned mantissas for the interval ratios.
module ppy_loop_cordic
  import ppy_loops_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                       in_valid,
    input logic                       in_linear,
    input logic                       in_ratio,
    input logic                       in_four_quadrant,
    input logic signed [  NORM_W-1:0] in_x,
    input logic signed [  NORM_W-1:0] in_y,
    input logic        [CORDIC_W-2:0] in_mag_early,
    input logic        [CORDIC_W-2:0] in_mag_late,
    input logic        [   TAG_W-1:0] in_tag,

    output logic                       busy,
    output logic                       out_valid,
    output logic signed [ ANGLE_W-1:0] out_result,
    output logic        [CORDIC_W-2:0] out_magnitude,
    output logic        [   TAG_W-1:0] out_tag
);

  localparam int STAGES = CORDIC_ITERATIONS / 2;

  // atan(2^-i) in 2^-20 cycle
  localparam logic [CORDIC_W-1:0] ATAN_TABLE[CORDIC_ITERATIONS] = '{
      20'd131072,
      20'd77376,
      20'd40884,
      20'd20753,
      20'd10417,
      20'd5213,
      20'd2607,
      20'd1304,
      20'd652,
      20'd326,
      20'd163,
      20'd81,
      20'd41,
      20'd20,
      20'd10,
      20'd5
  };

  logic                       valid_q       [STAGES+1];
  logic                       pass_q        [STAGES+1];
  logic                       linear_q      [STAGES+1];
  logic                       ratio_q       [STAGES+1];
  logic                       zero_q        [STAGES+1];
  logic signed [CORDIC_W-1:0] x_q           [STAGES+1];
  logic signed [CORDIC_W-1:0] y_q           [STAGES+1];
  logic        [CORDIC_W-1:0] z_q           [STAGES+1];
  logic        [   TAG_W-1:0] tag_q         [STAGES+1];

  // Start values
  logic signed [CORDIC_W-1:0] start_x;
  logic signed [CORDIC_W-1:0] start_y;
  logic        [CORDIC_W-1:0] start_z;
  // Bit 0 of the envelope terms is shifted out on purpose.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [  CORDIC_W:0] envelope_sum;
  logic signed [  CORDIC_W:0] envelope_diff;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    envelope_sum = $signed({2'b00, in_mag_early}) + $signed({2'b00, in_mag_late});
    envelope_diff = $signed({2'b00, in_mag_early}) - $signed({2'b00, in_mag_late});
    start_z = '0;
    if (in_ratio) begin
      start_x = CORDIC_W'(unsigned'(in_x));
      start_y = CORDIC_W'(unsigned'(in_y));
    end else if (in_linear) begin
      start_x = envelope_sum[CORDIC_W:1];
      start_y = envelope_diff[CORDIC_W:1];
    end else begin
      start_x = {{2{in_x[NORM_W-1]}}, in_x, 2'b00};
      start_y = {{2{in_y[NORM_W-1]}}, in_y, 2'b00};
      if (start_x < 0) begin
        start_x = -start_x;
        start_y = -start_y;
        if (in_four_quadrant) start_z = CORDIC_W'(1) << (CORDIC_W - 1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q[0] <= 1'b0;
    else valid_q[0] <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      linear_q[0] <= in_linear;
      ratio_q[0]  <= in_ratio;
      zero_q[0]   <= in_linear && !in_ratio && (envelope_sum == 0);
      x_q[0]      <= start_x;
      y_q[0]      <= start_y;
      z_q[0]      <= start_z;
      tag_q[0]    <= in_tag;
    end
  end

  // Stage 0 takes a looped-back operation ahead of a new one
  logic loop_back;

  assign loop_back = valid_q[STAGES] && !pass_q[STAGES];
  assign busy = valid_q[STAGES-1] && !pass_q[STAGES-1];

  // Iterations
  for (genvar i = 0; i < STAGES; i++) begin : g_stage
    logic                       stage_valid;
    logic                       stage_pass;
    logic                       stage_linear;
    logic                       stage_ratio;
    logic                       stage_zero;
    logic signed [CORDIC_W-1:0] stage_x;
    logic signed [CORDIC_W-1:0] stage_y;
    logic        [CORDIC_W-1:0] stage_z;
    logic        [   TAG_W-1:0] stage_tag;
    logic signed [CORDIC_W-1:0] x_shifted;
    logic signed [CORDIC_W-1:0] y_shifted;
    logic        [CORDIC_W-1:0] z_step;
    logic signed [CORDIC_W-1:0] next_x;
    logic signed [CORDIC_W-1:0] next_y;
    logic        [CORDIC_W-1:0] next_z;

    if (i == 0) begin : g_entry
      always_comb begin
        stage_valid  = loop_back || valid_q[0];
        stage_pass   = loop_back;
        stage_linear = loop_back ? linear_q[STAGES] : linear_q[0];
        stage_ratio  = loop_back ? ratio_q[STAGES] : ratio_q[0];
        stage_zero   = loop_back ? zero_q[STAGES] : zero_q[0];
        stage_x      = loop_back ? x_q[STAGES] : x_q[0];
        stage_y      = loop_back ? y_q[STAGES] : y_q[0];
        stage_z      = loop_back ? z_q[STAGES] : z_q[0];
        stage_tag    = loop_back ? tag_q[STAGES] : tag_q[0];
      end
    end else begin : g_inner
      always_comb begin
        stage_valid  = valid_q[i];
        stage_pass   = pass_q[i];
        stage_linear = linear_q[i];
        stage_ratio  = ratio_q[i];
        stage_zero   = zero_q[i];
        stage_x      = x_q[i];
        stage_y      = y_q[i];
        stage_z      = z_q[i];
        stage_tag    = tag_q[i];
      end
    end

    always_comb begin
      x_shifted = stage_pass ? (stage_x >>> (i + STAGES)) : (stage_x >>> i);
      y_shifted = stage_pass ? (stage_y >>> (i + STAGES)) : (stage_y >>> i);
      if (stage_linear) begin
        z_step = stage_pass ? (CORDIC_W'(1) << (18 - i - STAGES)) : (CORDIC_W'(1) << (18 - i));
      end else begin
        z_step = stage_pass ? ATAN_TABLE[i+STAGES] : ATAN_TABLE[i];
      end
      next_x = stage_x;
      if (!stage_y[CORDIC_W-1]) begin
        if (!stage_linear) next_x = stage_x + y_shifted;
        next_y = stage_y - x_shifted;
        next_z = stage_z + z_step;
      end else begin
        if (!stage_linear) next_x = stage_x - y_shifted;
        next_y = stage_y + x_shifted;
        next_z = stage_z - z_step;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid_q[i+1] <= 1'b0;
      else valid_q[i+1] <= stage_valid;
    end

    always_ff @(posedge clk) begin
      if (stage_valid) begin
        pass_q[i+1]   <= stage_pass;
        linear_q[i+1] <= stage_linear;
        ratio_q[i+1]  <= stage_ratio;
        zero_q[i+1]   <= stage_zero;
        x_q[i+1]      <= next_x;
        y_q[i+1]      <= next_y;
        z_q[i+1]      <= next_z;
        tag_q[i+1]    <= stage_tag;
      end
    end
  end

  // Rounding and saturation
  // The low four angle bits are rounded away.
  // verilator lint_off UNUSEDSIGNAL
  logic        [CORDIC_W-1:0] angle_rounded;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [CORDIC_W-1:0] quotient_rounded;
  // verilator lint_off UNUSEDSIGNAL
  logic        [CORDIC_W-1:0] ratio_rounded;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [ ANGLE_W-1:0] result;

  // The ratio is unsigned and below 2^16, so it takes the result field whole.
  always_comb begin
    angle_rounded = z_q[STAGES] + CORDIC_W'(8);
    quotient_rounded = ($signed(z_q[STAGES]) + 20'sd4) >>> 3;
    ratio_rounded = (z_q[STAGES] + CORDIC_W'(4)) >> 3;
    if (!linear_q[STAGES]) result = angle_rounded[CORDIC_W-1:4];
    else if (ratio_q[STAGES]) result = ANGLE_W'(ratio_rounded);
    else if (zero_q[STAGES]) result = '0;
    else if (quotient_rounded > 32767) result = 16'sd32767;
    else if (quotient_rounded < -32768) result = -16'sd32768;
    else result = quotient_rounded[ANGLE_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= valid_q[STAGES] && pass_q[STAGES];
  end

  always_ff @(posedge clk) begin
    if (valid_q[STAGES] && pass_q[STAGES]) begin
      out_result    <= result;
      out_magnitude <= x_q[STAGES][CORDIC_W-2:0];
      out_tag       <= tag_q[STAGES];
    end
  end

endmodule
