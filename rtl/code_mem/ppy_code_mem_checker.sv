// Code memory checks: fixed replica latency, one grant a table, correlator first
// verilator lint_off SYNCASYNCNET
// The properties sample the asynchronous reset in disable iff, which is intended.
module ppy_code_mem_checker
  import ppy_pkg::*;
#(
    parameter int PRIMARY_CLIENTS   = 3,
    parameter int SECONDARY_CLIENTS = 3
) (
    input logic core_clk,
    input logic core_rst_n,

    input logic        corr_code_prime_valid,
    input code_prime_t corr_code_prime,
    input logic        corr_code_group_valid,
    input logic        corr_code_group_start,
    input logic        code_corr_replica_valid,

    input logic sync_code_read_valid,
    input logic code_sync_read_ready,
    input logic code_sync_read_data_valid,
    input logic host_code_write_valid,
    input logic code_host_write_ready,

    input logic [  PRIMARY_CLIENTS-1:0] primary_request,
    input logic [  PRIMARY_CLIENTS-1:0] primary_grant,
    input logic [SECONDARY_CLIENTS-1:0] secondary_request,
    input logic [SECONDARY_CLIENTS-1:0] secondary_grant
);

  localparam int SEC_TABLE_BITS = SECONDARY_WORDS * WORD_W;

  logic [3:0] clocks_since_reset_q;
  logic [3:0] clocks_since_prime_q;
  logic       primed_since_start_q;
  logic       prime_seen_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      clocks_since_reset_q <= '0;
      clocks_since_prime_q <= '0;
      primed_since_start_q <= 1'b0;
      prime_seen_q         <= 1'b0;
    end else begin
      if (clocks_since_reset_q != '1) clocks_since_reset_q <= clocks_since_reset_q + 4'd1;

      if (corr_code_prime_valid) clocks_since_prime_q <= 4'd1;
      else if (clocks_since_prime_q != '1) clocks_since_prime_q <= clocks_since_prime_q + 4'd1;

      if (corr_code_prime_valid) primed_since_start_q <= 1'b1;
      else if (corr_code_group_valid && corr_code_group_start) primed_since_start_q <= 1'b0;

      if (corr_code_prime_valid) prime_seen_q <= 1'b1;
    end
  end

  // Replica timing
  a_fixed_latency :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      clocks_since_reset_q >= 4'(CODE_LATENCY) |->
      code_corr_replica_valid == $past(
      corr_code_group_valid, CODE_LATENCY
  ))
  else $error("replica valid does not follow the group by CODE_LATENCY clocks");

  // Arbitration
  a_primary_one_grant :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) $onehot0(primary_grant))
  else $error("primary table granted to more than one client");

  a_secondary_one_grant :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) $onehot0(secondary_grant))
  else $error("secondary table granted to more than one client");

  a_primary_grant_requested :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      (primary_grant & ~primary_request) == '0)
  else $error("primary table granted without a request");

  a_secondary_grant_requested :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      (secondary_grant & ~secondary_request) == '0)
  else $error("secondary table granted without a request");

  // Client 0 is the read port, offered the table only in the clock after
  // one without a correlator request, and client 1 the correlator.
  a_primary_correlator_waits_one :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      primary_request[1] && !primary_grant[1] |=> !primary_request[0])
  else $error("correlator primary read delayed twice");

  a_secondary_correlator_waits_one :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      secondary_request[1] && !secondary_grant[1] |=> !secondary_request[0])
  else $error("correlator secondary read delayed twice");

  // Fixed priority, and a table never idles while a client waits
  for (genvar client = 1; client < PRIMARY_CLIENTS; client++) begin : g_primary_order
    a_primary_priority :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        primary_grant[client] |-> primary_request[client-1:0] == '0)
    else $error("primary table granted past a client ahead of it");
  end

  for (genvar client = 1; client < SECONDARY_CLIENTS; client++) begin : g_secondary_order
    a_secondary_priority :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        secondary_grant[client] |-> secondary_request[client-1:0] == '0)
    else $error("secondary table granted past a client ahead of it");
  end

  a_primary_work_conserving :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      primary_request != '0 |-> primary_grant != '0)
  else $error("primary table idle with a request waiting");

  a_secondary_work_conserving :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      secondary_request != '0 |-> secondary_grant != '0)
  else $error("secondary table idle with a request waiting");

  // Correlator protocol
  a_start_after_prime :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      corr_code_group_valid && corr_code_group_start |->
      primed_since_start_q && clocks_since_prime_q >= 4'(PRIME_LEAD_CLOCKS))
  else $error("slot start without a prime PRIME_LEAD_CLOCKS earlier");

  a_group_after_prime :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      corr_code_group_valid |-> prime_seen_q)
  else $error("group before any prime");

  a_prime_in_code :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      corr_code_prime_valid |->
      corr_code_prime.cfg.code_len != '0 && corr_code_prime.chip < corr_code_prime.cfg.code_len)
  else $error("prime chip outside the code");

  a_prime_in_secondary :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      corr_code_prime_valid && corr_code_prime.cfg.sec_len != '0 |->
      corr_code_prime.sec_index < corr_code_prime.cfg.sec_len &&
      32'(corr_code_prime.cfg.sec_slot) * SECONDARY_SLOT_BITS +
      32'(corr_code_prime.cfg.sec_len) <= SEC_TABLE_BITS)
  else $error("prime secondary index or code outside the table");

  // Handshakes
  a_sync_data_follows_accept :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      clocks_since_reset_q >= 4'd1 |->
      code_sync_read_data_valid == $past(
      sync_code_read_valid && code_sync_read_ready
  ))
  else $error("sync read data not one clock after its accept");

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      a_closed_in_reset :
      assert (!code_host_write_ready && !code_sync_read_ready)
      else $error("a port accepted a transfer in reset");
    end
  end

  a_host_ready_needs_valid :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      code_host_write_ready |-> host_code_write_valid)
  else $error("host write ready without a write");

endmodule

bind ppy_code_mem ppy_code_mem_checker #(
    .PRIMARY_CLIENTS  (PRIMARY_CLIENTS),
    .SECONDARY_CLIENTS(SECONDARY_CLIENTS)
) u_checker (.*);

// verilator lint_on SYNCASYNCNET
