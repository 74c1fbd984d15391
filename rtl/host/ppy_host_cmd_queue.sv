// Command queue between CMD_PUSH and the dispatcher
//
// The entries sit in a two-port RAM. At 3,456 bits it is below the size at
// which the wrapper picks macros on its own, so the host sets ENTRY_MACROS
// to save the flops and the read multiplexer. Built on its own, as in the
// formal harness, the queue keeps the entries in flops.
module ppy_host_cmd_queue
  import ppy_pkg::*;
#(
    parameter bit ENTRY_MACROS = 1'b0
) (
    input logic core_clk,
    input logic core_rst_n,

    // Push side
    input  logic                           regs_queue_push,
    input  logic [         7:0]            regs_queue_opcode,
    input  logic [NUM_ARGS-1:0][ARG_W-1:0] regs_queue_args,
    output logic                           queue_regs_full,
    output logic [         4:0]            queue_regs_level,
    output logic [CMD_ID_W-1:0]            queue_regs_last_id,

    // Pop side, entry valid one clock after the pop
    input  logic                           dispatch_queue_pop,
    output logic                           queue_dispatch_empty,
    output logic [         7:0]            queue_dispatch_opcode,
    output logic [NUM_ARGS-1:0][ARG_W-1:0] queue_dispatch_args,
    output logic [CMD_ID_W-1:0]            queue_dispatch_cmd_id
);

  localparam int PTR_W = $clog2(CMD_QUEUE_DEPTH);
  localparam int ENTRY_W = CMD_ID_W + NUM_ARGS * ARG_W + 8;

  logic [   PTR_W-1:0] head_q;
  logic [   PTR_W-1:0] tail_q;
  logic [     PTR_W:0] level_q;
  logic [CMD_ID_W-1:0] next_id_q;
  logic [CMD_ID_W-1:0] last_id_q;
  logic [ ENTRY_W-1:0] read_entry;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      level_q <= '0;
      next_id_q <= '0;
      last_id_q <= '0;
    end else begin
      if (regs_queue_push) begin
        tail_q <= tail_q + 1'b1;
        next_id_q <= next_id_q + 1'b1;
        last_id_q <= next_id_q;
      end
      if (dispatch_queue_pop) head_q <= head_q + 1'b1;
      case ({
        regs_queue_push, dispatch_queue_pop
      })
        2'b10:   level_q <= level_q + 1'b1;
        2'b01:   level_q <= level_q - 1'b1;
        default: level_q <= level_q;
      endcase
    end
  end

  ppy_ram_1r1w #(
      .DEPTH       (CMD_QUEUE_DEPTH),
      .WIDTH       (ENTRY_W),
      .SMALL_MACROS(ENTRY_MACROS)
  ) u_entries (
      .clk       (core_clk),
      .write_en  (regs_queue_push),
      .write_addr(tail_q),
      .write_data({next_id_q, regs_queue_args, regs_queue_opcode}),
      .read_en   (dispatch_queue_pop),
      .read_addr (head_q),
      .read_data (read_entry)
  );

  assign queue_regs_full = level_q == (PTR_W + 1)'(CMD_QUEUE_DEPTH);
  assign queue_regs_level = 5'(level_q);
  assign queue_regs_last_id = last_id_q;
  assign queue_dispatch_empty = level_q == '0;
  assign {queue_dispatch_cmd_id, queue_dispatch_args, queue_dispatch_opcode} = read_entry;

endmodule
