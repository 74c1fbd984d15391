// Order, level and ID checks of the host command queue, bound into ppy_host_cmd_queue
// verilator lint_off SYNCASYNCNET
// The properties sample the asynchronous reset in disable iff, which is intended.
module ppy_host_cmd_queue_checker
  import ppy_pkg::*;
(
    input logic                           core_clk,
    input logic                           core_rst_n,
    input logic                           regs_queue_push,
    input logic [         7:0]            regs_queue_opcode,
    input logic [NUM_ARGS-1:0][ARG_W-1:0] regs_queue_args,
    input logic                           queue_regs_full,
    input logic [         4:0]            queue_regs_level,
    input logic [CMD_ID_W-1:0]            queue_regs_last_id,
    input logic                           dispatch_queue_pop,
    input logic                           queue_dispatch_empty,
    input logic [         7:0]            queue_dispatch_opcode,
    input logic [NUM_ARGS-1:0][ARG_W-1:0] queue_dispatch_args,
    input logic [CMD_ID_W-1:0]            queue_dispatch_cmd_id,

    // Queue pointers
    input logic [$clog2(CMD_QUEUE_DEPTH)-1:0] tail_q,
    input logic [$clog2(CMD_QUEUE_DEPTH)-1:0] head_q
);

  localparam int ENTRY_W = CMD_ID_W + NUM_ARGS * ARG_W + 8;
  localparam int PTR_W = $clog2(CMD_QUEUE_DEPTH);

  // Reference queue with its own command IDs
  logic [ ENTRY_W-1:0] model       [$];
  logic [CMD_ID_W-1:0] next_id_q;
  logic [CMD_ID_W-1:0] pop_id_q;
  logic [ ENTRY_W-1:0] expected_q;
  logic                check_q;
  int                  model_count;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      model.delete();
      next_id_q  <= '0;
      pop_id_q   <= '0;
      expected_q <= '0;
      check_q    <= 1'b0;
    end else begin
      check_q <= dispatch_queue_pop && model.size() != 0;
      if (dispatch_queue_pop && model.size() != 0) begin
        expected_q <= model.pop_front();
        pop_id_q   <= pop_id_q + 1'b1;
      end
      if (regs_queue_push) begin
        model.push_back({next_id_q, regs_queue_args, regs_queue_opcode});
        next_id_q <= next_id_q + 1'b1;
      end
    end
  end

  always_comb model_count = model.size();

  a_queue_level_matches :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      32'(queue_regs_level) == model_count)
  else $error("command queue level %0d, %0d commands held", queue_regs_level, model_count);

  a_queue_full_at_depth :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      queue_regs_full == (model_count == CMD_QUEUE_DEPTH))
  else $error("command queue full flag wrong");

  a_queue_empty_at_zero :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      queue_dispatch_empty == (model_count == 0))
  else $error("command queue empty flag wrong");

  a_queue_in_order :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      check_q |-> {queue_dispatch_cmd_id, queue_dispatch_args, queue_dispatch_opcode} == expected_q)
  else $error("command queue entry popped out of order or changed");

  a_queue_last_id :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) $past(
      regs_queue_push
  ) |-> queue_regs_last_id == next_id_q - 1'b1)
  else $error("command queue last ID wrong");

  // Pointers are the low bits of the push and pop counts, so a held slot's
  // command ID has its slot number as low bits
  a_queue_tail_at_push_count :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) tail_q == PTR_W'(next_id_q))
  else $error("command queue write pointer %0d after %0d pushes", tail_q, next_id_q);

  a_queue_head_at_pop_count :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) head_q == PTR_W'(pop_id_q))
  else $error("command queue read pointer %0d after %0d pops", head_q, pop_id_q);

endmodule

bind ppy_host_cmd_queue ppy_host_cmd_queue_checker u_queue_checker (.*);

// verilator lint_on SYNCASYNCNET
