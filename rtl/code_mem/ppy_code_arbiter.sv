// Fixed-priority grant for one code table port, client 0 first
module ppy_code_arbiter #(
    parameter int NUM_CLIENTS = 3
) (
    input  logic [NUM_CLIENTS-1:0] request,
    output logic [NUM_CLIENTS-1:0] grant
);

  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      grant[client] = request[client] && !taken;
      taken = taken || request[client];
    end
  end

endmodule
