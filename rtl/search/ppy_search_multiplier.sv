// Serial multiplier, a signed operand times an unsigned 32-bit operand
//
// The 32-bit operand is taken eight bits a clock, and each partial product is
// registered before it is added, so no stage holds more than one product or
// one wide add. The product is valid from the clock in which done is high
// until the next start.
module ppy_search_multiplier
  import ppy_search_pkg::*;
#(
    parameter int A_W = RATE_W,
    parameter int PRODUCT_W = 66
) (
    input logic clk,
    input logic rst_n,

    input  logic                        start,
    input  logic signed [      A_W-1:0] a,
    input  logic        [         31:0] b,
    output logic                        idle,
    output logic                        done,
    output logic signed [PRODUCT_W-1:0] product
);

  logic busy_q;
  logic [2:0] step_q;
  logic signed [A_W-1:0] a_q;
  logic [31:0] b_q;
  logic signed [A_W+8:0] partial_q;
  logic partial_valid_q;
  logic [2:0] partial_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= '0;
      partial_valid_q <= 1'b0;
      partial_step_q <= '0;
    end else begin
      partial_valid_q <= busy_q;
      partial_step_q  <= step_q;
      if (start) begin
        busy_q <= 1'b1;
        step_q <= '0;
      end else if (busy_q) begin
        step_q <= step_q + 1'b1;
        if (step_q == 3'd3) busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic signed [A_W+8:0] byte_value;
    if (start) begin
      a_q <= a;
      b_q <= b;
      product <= '0;
    end else if (partial_valid_q) begin
      product <= product + (PRODUCT_W'(partial_q) <<< (8 * partial_step_q));
    end
    byte_value = (A_W + 9)'({1'b0, b_q[8*step_q+:8]});
    partial_q <= (A_W + 9)'(a_q) * byte_value;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done <= 1'b0;
    else done <= partial_valid_q && partial_step_q == 3'd3;
  end

  assign idle = !busy_q && !partial_valid_q && !done;

endmodule
