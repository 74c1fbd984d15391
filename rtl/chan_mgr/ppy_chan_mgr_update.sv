// Channel manager loop update filter.
//
// An update is taken into a holding register whenever that register is empty,
// so the ready is a register and never depends on the update presented. The
// held update is written once its channel's slot is not protected and no TRK
// lands, because the landing TRK takes the NCO word RAM's write port. An
// update whose task number is no longer the channel's when it would be
// written is dropped instead.
module ppy_chan_mgr_update
  import ppy_pkg::*;
#(
    parameter int NUM_CHANNELS = 48
) (
    input logic core_clk,
    input logic core_rst_n,
    input logic core_ready,

    input  logic        loops_mgr_update_valid,
    output logic        mgr_loops_update_ready,
    input  nco_update_t loops_mgr_update,
    output nco_update_t update_held,
    output logic        update_release,
    input  task_t       task_id               [NUM_CHANNELS],
    output logic        update_match,
    output logic        update_write,

    input logic [NUM_CHANNELS-1:0] protected_mask,
    input logic                    land_enable
);

  localparam int INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int DROP_COUNT_W = 16;

  logic                    held_valid_q;
  logic                    ready_q;
  logic                    update_take;
  logic                    held_in_range;
  logic [     INDEX_W-1:0] held_index;
  // Read by the unit testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DROP_COUNT_W-1:0] update_drop_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Holding register
  assign update_take = loops_mgr_update_valid && ready_q;
  assign mgr_loops_update_ready = ready_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      held_valid_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      if (update_take) held_valid_q <= 1'b1;
      else if (update_release) held_valid_q <= 1'b0;
      ready_q <= !update_take && !(held_valid_q && !update_release);
    end
  end

  always_ff @(posedge core_clk) begin
    if (update_take) update_held <= loops_mgr_update;
  end

  // Release
  assign held_in_range = update_held.channel < CHAN_W'(NUM_CHANNELS);
  assign held_index = held_in_range ? INDEX_W'(update_held.channel) : '0;
  assign update_release = held_valid_q && core_ready && (!held_in_range
      || (!protected_mask[held_index] && !land_enable));
  assign update_match = held_in_range && (update_held.task_id == task_id[held_index]);
  assign update_write = update_release && update_match;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) update_drop_count <= '0;
    else if (update_release && !update_match) update_drop_count <= update_drop_count + 1'b1;
  end

endmodule
