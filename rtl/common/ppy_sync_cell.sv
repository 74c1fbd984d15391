// Multi-flop synchronizer for single bits and Gray-coded buses
module ppy_sync_cell #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  logic [STAGES-1:0][WIDTH-1:0] stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[STAGES-2:0], d};
    end
  end

  assign q = stage[STAGES-1];

  // Only single bits and Gray codes may cross here, so the input must never
  // change more than one bit in a clock of the receiving domain.
`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "ppy_sync_cell needs at least two stages");
  end
`endif

endmodule
