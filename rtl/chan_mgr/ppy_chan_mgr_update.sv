// Channel manager loop update filter.
//
// A loop update is held off while its channel's slot is protected and while
// any TRK lands, because the landing TRK takes the NCO word RAM's write port.
// An update whose task number is no longer the channel's is taken and dropped.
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
    // Only the channel and task number are looked at here
    /* verilator lint_off UNUSEDSIGNAL */
    input  nco_update_t loops_mgr_update,
    /* verilator lint_on UNUSEDSIGNAL */
    input  task_t       update_task,
    output logic        update_match,
    output logic        update_write,

    input logic [NUM_CHANNELS-1:0] protected_mask,
    input logic                    land_enable
);

  localparam int INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int DROP_COUNT_W = 16;

  logic                    update_in_range;
  logic [     INDEX_W-1:0] update_index;
  logic                    update_accept;
  // Read by the unit testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DROP_COUNT_W-1:0] update_drop_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign update_in_range = loops_mgr_update.channel < CHAN_W'(NUM_CHANNELS);
  assign update_index = update_in_range ? INDEX_W'(loops_mgr_update.channel) : '0;
  assign mgr_loops_update_ready = core_ready && (!update_in_range
      || (!protected_mask[update_index] && !land_enable));
  assign update_accept = loops_mgr_update_valid && mgr_loops_update_ready;
  assign update_match = update_in_range && (loops_mgr_update.task_id == update_task);
  assign update_write = update_accept && update_match;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) update_drop_count <= '0;
    else if (update_accept && !update_match) update_drop_count <= update_drop_count + 1'b1;
  end

endmodule
