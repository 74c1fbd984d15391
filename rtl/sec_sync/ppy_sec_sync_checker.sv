// Protocol and invariant checks of the secondary sync unit, bound into ppy_sec_sync
// verilator lint_off UNUSEDSIGNAL
module ppy_sec_sync_checker
  import ppy_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    input logic                                sync_mgr_job_ready,
    input logic                                job_accept,
    input logic                                job_in_range,
    input logic                                job_is_long,
    input sync_job_t                           mgr_sync_job,
    input logic                                long_busy_q,
    input channel_t                            long_channel_q,
    input logic                                fifo_push,
    input logic                                fifo_full,
    input logic                                engine_pool_read,
    input logic                                op_port,
    input logic                                sync_mgr_result_valid,
    input logic                                mgr_sync_result_ready,
    input sync_result_t                        sync_mgr_result,
    input logic                                sync_host_record_valid,
    input logic                                host_sync_record_ready,
    input record_t                             sync_host_record,
    input logic                                sync_code_read_valid,
    input logic                                code_sync_read_ready,
    input logic         [SECONDARY_ADDR_W-1:0] sync_code_read_addr
);

  logic in_reset_q;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) in_reset_q <= 1'b1;
    else in_reset_q <= 1'b0;
  end

  // Nothing accepted or offered in reset
  a_reset_quiet :
  assert property (@(posedge core_clk) in_reset_q |->
      !sync_mgr_job_ready && !sync_mgr_result_valid && !sync_host_record_valid
      && !sync_code_read_valid);

  // Accumulation never loses a prompt
  a_no_prompt_loss :
  assert property (@(posedge core_clk) disable iff (in_reset_q) fifo_push |-> !fifo_full);

  a_pool_port_exclusive :
  assert property (@(posedge core_clk) disable iff (in_reset_q) engine_pool_read |-> !op_port);

  // Jobs
  a_job_fields :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      job_accept && !mgr_sync_job.cancel |->
      mgr_sync_job.sec_len >= SEC_LEN_W'(2) && mgr_sync_job.sec_len <= SEC_LEN_W'(MAX_SEC_LEN)
      && mgr_sync_job.k_periods != 3'd0);

  a_long_job_while_busy :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      job_accept && job_in_range && !mgr_sync_job.cancel && job_is_long
      |-> !long_busy_q || long_channel_q == mgr_sync_job.channel);

  // Outputs hold until taken
  a_result_hold :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      sync_mgr_result_valid && !mgr_sync_result_ready
      |=> sync_mgr_result_valid && $stable(
      sync_mgr_result
  ));

  a_record_hold :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      sync_host_record_valid && !host_sync_record_ready
      |=> sync_host_record_valid && $stable(
      sync_host_record
  ));

  a_code_request_hold :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      sync_code_read_valid && !code_sync_read_ready
      |=> sync_code_read_valid && $stable(
      sync_code_read_addr
  ));

  a_code_address_range :
  assert property (@(posedge core_clk) disable iff (in_reset_q)
      sync_code_read_valid |-> sync_code_read_addr < SECONDARY_ADDR_W'(SECONDARY_WORDS));

endmodule
