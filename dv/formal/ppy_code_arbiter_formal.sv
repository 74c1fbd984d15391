// Formal harness of the code table arbiter
module ppy_code_arbiter_formal #(
    parameter int NUM_CLIENTS = 3
) (
    input logic                   clk,
    input logic [NUM_CLIENTS-1:0] request
);

  logic [NUM_CLIENTS-1:0] grant;
  logic [NUM_CLIENTS-1:0] lower_request;

  ppy_code_arbiter #(
      .NUM_CLIENTS(NUM_CLIENTS)
  ) u_arbiter (
      .request(request),
      .grant  (grant)
  );

  // Requests of every client ahead of each one
  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_lower
    if (client == 0) begin : g_first
      assign lower_request[client] = 1'b0;
    end else begin : g_rest
      assign lower_request[client] = |request[client-1:0];
    end
  end

  arbiter_one_grant :
  assert property (@(posedge clk) (grant & (grant - 1'b1)) == '0);

  arbiter_grant_requested :
  assert property (@(posedge clk) (grant & ~request) == '0);

  arbiter_priority_order :
  assert property (@(posedge clk) (grant & lower_request) == '0);

  arbiter_work_conserving :
  assert property (@(posedge clk) (request == '0) || (grant != '0));

  arbiter_correlator_never_waits :
  assert property (@(posedge clk) grant[0] == request[0]);

endmodule
