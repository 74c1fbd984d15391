// Formal harness of the host command queue
//
// Pushes are gated by full and pops by empty, as the register file and the
// dispatcher do. We follow one command, picked at a free time. The order
// proof checks the slot it was written to: nothing overwrites that slot while
// the command waits, and the pop that reaches it reads that slot. The data
// checks follow the popped entry end to end. There the opcode carries a marker
// bit that only the followed command sets and the arguments are held at zero,
// because free arguments made the solver too slow. Every pop then checks the
// marker and the command ID, so a skipped or repeated entry is caught.
module ppy_host_cmd_queue_formal
  import ppy_pkg::*;
#(
    parameter bit CHECK_DATA = 1'b0,
    parameter bit CHECK_SLOTS = 1'b0,
    parameter bit CHECK_HELD_IDS = 1'b0,
    parameter bit COVER_WRAP = 1'b0
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           push_request,
    input logic [         7:0]            free_opcode,
    input logic [NUM_ARGS-1:0][ARG_W-1:0] free_args,
    input logic                           pop_request,
    input logic                           pick
);

  localparam int COUNT_W = $clog2(CMD_QUEUE_DEPTH) + 1;
  localparam int PTR_W = $clog2(CMD_QUEUE_DEPTH);

  logic                           full;
  logic [         4:0]            level;
  logic [CMD_ID_W-1:0]            last_id;
  logic                           empty;
  logic [         7:0]            out_opcode;
  logic [NUM_ARGS-1:0][ARG_W-1:0] out_args;
  logic [CMD_ID_W-1:0]            out_cmd_id;
  logic                           push;
  logic                           pop;
  logic [         7:0]            opcode;
  logic [NUM_ARGS-1:0][ARG_W-1:0] args;
  logic                           start_tracking;

  assign opcode = CHECK_DATA ? 8'(start_tracking) : free_opcode;
  assign args = CHECK_DATA ? '0 : free_args;
  assign push = push_request && !full;
  assign pop = pop_request && !empty;

  ppy_host_cmd_queue u_queue (
      .core_clk             (clk),
      .core_rst_n           (rst_n),
      .regs_queue_push      (push),
      .regs_queue_opcode    (opcode),
      .regs_queue_args      (args),
      .queue_regs_full      (full),
      .queue_regs_level     (level),
      .queue_regs_last_id   (last_id),
      .dispatch_queue_pop   (pop),
      .queue_dispatch_empty (empty),
      .queue_dispatch_opcode(out_opcode),
      .queue_dispatch_args  (out_args),
      .queue_dispatch_cmd_id(out_cmd_id)
  );

  // Reset first
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Reference count and command IDs
  logic [ COUNT_W-1:0] count_q;
  logic [CMD_ID_W-1:0] next_id_q;
  logic                pushed_once_q;
  logic [CMD_ID_W-1:0] last_pushed_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      next_id_q <= '0;
      pushed_once_q <= 1'b0;
      last_pushed_id_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
      if (push) begin
        next_id_q <= next_id_q + 1'b1;
        last_pushed_id_q <= next_id_q;
        pushed_once_q <= 1'b1;
      end
    end
  end

  // Tracked command
  logic                tracking_q;
  logic [ COUNT_W-1:0] ahead_q;
  logic [   PTR_W-1:0] tracked_slot_q;
  logic [CMD_ID_W-1:0] tracked_id_q;
  logic                check_q;
  logic                popped_q;
  logic [CMD_ID_W-1:0] pop_id_q;
  logic                tracked_out;

  assign start_tracking = push && pick && !tracking_q;
  assign tracked_out = tracking_q && pop && ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
      tracked_slot_q <= '0;
      tracked_id_q <= '0;
      check_q <= 1'b0;
      popped_q <= 1'b0;
      pop_id_q <= '0;
    end else begin
      check_q  <= tracked_out;
      popped_q <= pop;
      if (pop) pop_id_q <= pop_id_q + 1'b1;
      if (start_tracking) begin
        tracking_q <= 1'b1;
        ahead_q <= count_q - COUNT_W'(pop);
        tracked_slot_q <= u_queue.tail_q;
        tracked_id_q <= next_id_q;
      end else if (tracking_q) begin
        if (tracked_out) tracking_q <= 1'b0;
        if (pop && ahead_q != '0) ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Slot of the tracked command
  queue_tracked_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tracking_q && push && u_queue.tail_q == tracked_slot_q));

  queue_tracked_slot_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tracked_out || u_queue.head_q == tracked_slot_q);

  queue_tracked_inside :
  assert property (@(posedge clk) disable iff (!rst_n) !tracking_q || ahead_q < count_q);

  // Popped entry end to end
  queue_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(CHECK_DATA && popped_q) || {out_args, out_opcode} == (NUM_ARGS * ARG_W + 8)'(check_q));

  queue_tracked_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(CHECK_DATA && check_q) || out_cmd_id == tracked_id_q);

  queue_popped_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(CHECK_DATA && popped_q) || out_cmd_id == pop_id_q - 1'b1);

  // Level, full and empty
  queue_level_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(level) == 32'(count_q));

  queue_full_at_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      full == (count_q == COUNT_W'(CMD_QUEUE_DEPTH)));

  queue_empty_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count_q == '0));

  queue_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(CMD_QUEUE_DEPTH));

  queue_last_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pushed_once_q || last_id == last_pushed_id_q);

  // Reachability of the checked cases
  queue_reach_full :
  cover property (@(posedge clk) rst_n && full);

  queue_reach_tracked_pop :
  cover property (@(posedge clk) rst_n && check_q);

  // Pointer wraps, reached within the bounded depth only at the reduced size
  if (COVER_WRAP) begin : g_wrap
    queue_reach_tail_wrap :
    cover property (@(posedge clk) rst_n && push && next_id_q == CMD_ID_W'(CMD_QUEUE_DEPTH));

    queue_reach_head_wrap :
    cover property (@(posedge clk) rst_n && check_q && tracked_id_q == CMD_ID_W'(CMD_QUEUE_DEPTH));
  end

  // Induction strengthening on the queue state
  queue_pointer_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
      PTR_W'(u_queue.tail_q - u_queue.head_q) == PTR_W'(count_q));

  queue_tracked_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tracking_q || PTR_W'(u_queue.head_q + PTR_W'(ahead_q)) == tracked_slot_q);

  queue_next_id :
  assert property (@(posedge clk) disable iff (!rst_n) u_queue.next_id_q == next_id_q);

  // Induction strengthening on the stored entries of the 4-entry copy. Held
  // slots carry consecutive IDs from the head on, and only the followed
  // command's slot carries the marker and its ID. IDs are chained slot to
  // slot, because an ID written as an offset from the head left the solver
  // stuck on adder identities.
  localparam int BODY_W = NUM_ARGS * ARG_W + 8;
  localparam int ENTRY_W = CMD_ID_W + BODY_W;

  logic [ENTRY_W-1:0] stored_entry[CMD_QUEUE_DEPTH];
  logic               slot_held   [CMD_QUEUE_DEPTH];
  logic [  PTR_W-1:0] last_slot;

  assign last_slot = u_queue.tail_q - 1'b1;

  always_comb begin
    for (int slot = 0; slot < CMD_QUEUE_DEPTH; slot++) begin
      stored_entry[slot] = u_queue.u_entries.g_flops.memory[slot];
      slot_held[slot] = COUNT_W'(PTR_W'(PTR_W'(slot) - u_queue.head_q)) < count_q;
    end
  end

  always_comb begin
    if (CHECK_SLOTS && rst_n) begin
      assert (next_id_q == pop_id_q + CMD_ID_W'(count_q));
      for (int slot = 0; slot < CMD_QUEUE_DEPTH; slot++) begin
        if (slot_held[slot]) begin
          assert (stored_entry[slot][BODY_W-1:0] ==
                  BODY_W'(tracking_q && PTR_W'(slot) == tracked_slot_q));
          if (tracking_q && PTR_W'(slot) == tracked_slot_q) begin
            assert (stored_entry[slot][ENTRY_W-1:BODY_W] == tracked_id_q);
          end
          if (PTR_W'(slot) == u_queue.head_q) begin
            assert (stored_entry[slot][ENTRY_W-1:BODY_W] == pop_id_q);
          end
          if (PTR_W'(slot) == last_slot) begin
            assert (stored_entry[slot][ENTRY_W-1:BODY_W] + 1'b1 == next_id_q);
          end else begin
            assert (stored_entry[(slot+1)%CMD_QUEUE_DEPTH][ENTRY_W-1:BODY_W] ==
                    stored_entry[slot][ENTRY_W-1:BODY_W] + 1'b1);
          end
        end
      end
    end
  end

  // Induction strengthening that closes at 16 entries. The pointers are the
  // low bits of the push and pop counts, so a held slot's ID is its slot
  // number under the upper bits of the next pop's ID, plus one past the wrap.
  // Each slot is checked on its own, because the ID chain above did not
  // close at 16 entries within minutes.
  localparam int UPPER_W = CMD_ID_W - PTR_W;

  logic [CMD_ID_W-1:0] stored_id[CMD_QUEUE_DEPTH];
  logic [CMD_ID_W-1:0] expected_id[CMD_QUEUE_DEPTH];
  logic [UPPER_W-1:0] pop_upper;
  logic [UPPER_W-1:0] pop_upper_next;

  assign pop_upper = pop_id_q[CMD_ID_W-1:PTR_W];
  assign pop_upper_next = pop_upper + 1'b1;

  always_comb begin
    for (int slot = 0; slot < CMD_QUEUE_DEPTH; slot++) begin
      stored_id[slot] = stored_entry[slot][ENTRY_W-1:BODY_W];
      expected_id[slot] = {
        PTR_W'(slot) < u_queue.head_q ? pop_upper_next : pop_upper, PTR_W'(slot)
      };
    end
  end

  always_comb begin
    if (CHECK_HELD_IDS && rst_n) begin
      assert (next_id_q == pop_id_q + CMD_ID_W'(count_q));
      assert (u_queue.tail_q == PTR_W'(next_id_q));
      assert (u_queue.head_q == PTR_W'(pop_id_q));
      for (int slot = 0; slot < CMD_QUEUE_DEPTH; slot++) begin
        if (slot_held[slot]) begin
          assert (stored_entry[slot][BODY_W-1:0] ==
                  BODY_W'(tracking_q && PTR_W'(slot) == tracked_slot_q));
          assert (stored_id[slot] == expected_id[slot]);
          if (tracking_q && PTR_W'(slot) == tracked_slot_q) begin
            assert (stored_id[slot] == tracked_id_q);
          end
        end
      end
    end
  end

endmodule
