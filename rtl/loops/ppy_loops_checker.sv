// Assertions of the loops unit, bound into ppy_loops
// The asynchronous reset also disables the properties, which is intended.
// verilator lint_off SYNCASYNCNET
module ppy_loops_checker
  import ppy_pkg::*;
#(
    parameter int NUM_CHANNELS = 48,
    parameter int LEVEL_W = 3,
    parameter int RECORD_DEPTH = 4,
    parameter int UPDATE_DEPTH = 4,
    localparam int SLOT_W = $clog2(NUM_CHANNELS)
) (
    input logic core_clk,
    input logic core_rst_n,

    input logic        corr_loops_dump_valid,
    input logic        loops_corr_dump_ready,
    input dump_t       corr_loops_dump,
    input dump_t       fifo_read_data,
    input logic        loops_mgr_update_valid,
    input logic        mgr_loops_update_ready,
    input nco_update_t loops_mgr_update,
    input logic        loops_host_record_valid,
    input logic        host_loops_record_ready,
    input record_t     loops_host_record,

    input logic               dump_push,
    input logic               dump_pop,
    input logic [ SLOT_W-1:0] dump_write_ptr,
    input logic [ SLOT_W-1:0] dump_slot_q,
    input logic [   SLOT_W:0] dump_level,
    input logic               record_push,
    input logic [LEVEL_W-1:0] record_level,
    input logic               engine_done,
    input logic [LEVEL_W-1:0] update_level,
    input logic               engine_idle,
    input logic               engine_start,
    input logic               finish,

    // verilator lint_off UNUSEDSIGNAL
    input dump_t        dump_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic  [31:0] code_word
);

  localparam int MAX_LATENCY = 10000;
  localparam logic [63:0] RATE_MAX = 64'h7fff_ffff;

  // Dumps are never refused
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   corr_loops_dump_valid |-> loops_corr_dump_ready)
  else $error("loops: dump arrived while the dump FIFO was full");

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   dump_level <= (SLOT_W + 1)'(NUM_CHANNELS));

  assert property (@(posedge core_clk) disable iff (!core_rst_n) dump_pop |-> dump_level != '0);

  // Dumps leave the FIFO once and in order, read data one clock after the pop
  dump_t dump_model[$];
  dump_t dump_expected_q;
  logic dump_check_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      dump_model.delete();
      dump_expected_q <= '0;
      dump_check_q    <= 1'b0;
    end else begin
      dump_check_q <= dump_pop && dump_model.size() != 0;
      if (dump_pop && dump_model.size() != 0) dump_expected_q <= dump_model.pop_front();
      if (dump_push) dump_model.push_back(corr_loops_dump);
    end
  end

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   dump_check_q |-> fifo_read_data == dump_expected_q)
  else $error("loops: dump read out of order or changed");

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   32'(dump_level) == 32'(dump_model.size()))
  else $error("loops: dump level does not match the dumps held");

  // Output buffers
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   record_push |-> record_level < LEVEL_W'(RECORD_DEPTH))
  else $error("loops: record FIFO overflow");

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   engine_done |-> update_level < LEVEL_W'(UPDATE_DEPTH))
  else $error("loops: update FIFO overflow");

  assert property (@(posedge core_clk) disable iff (!core_rst_n) engine_start |-> engine_idle);

  // Code rate word within 1 and min(2^31 - 1, len << 22). TRK never admits a
  // length of 0, for which the word is 1.
  logic [63:0] length_limit;
  logic [63:0] rate_limit;

  assign length_limit = 64'(dump_q.code_len) << 22;
  assign rate_limit   = (length_limit < RATE_MAX) ? length_limit : RATE_MAX;

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   engine_done |-> code_word != '0 &&
                   (64'(code_word) <= rate_limit || code_word == 32'd1))
  else $error("loops: code rate word %h outside 1 and %h", code_word, rate_limit);

  // Valid and data hold until taken
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   loops_mgr_update_valid && !mgr_loops_update_ready |=>
                   loops_mgr_update_valid && $stable(
      loops_mgr_update
  ));

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   loops_host_record_valid && !host_loops_record_ready |=>
                   loops_host_record_valid && $stable(
      loops_host_record
  ));

  // Every dump finishes within MAX_LATENCY clocks of its arrival
  logic [31:0] now;
  logic [31:0] arrival[NUM_CHANNELS];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) now <= '0;
    else now <= now + 32'd1;
  end

  always_ff @(posedge core_clk) begin
    if (dump_push) arrival[dump_write_ptr] <= now;
  end

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   finish |-> (now - arrival[dump_slot_q]) <= MAX_LATENCY)
  else $error("loops: dump finished %0d clocks after arrival", now - arrival[dump_slot_q]);

endmodule
// verilator lint_on SYNCASYNCNET
