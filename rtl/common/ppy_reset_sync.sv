// Reset synchronizer, asynchronous assert and two-clock release
module ppy_reset_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic [1:0] stage;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      stage <= '0;
    end else begin
      stage <= {stage[0], 1'b1};
    end
  end

  assign rst_n_out = stage[1];

endmodule
