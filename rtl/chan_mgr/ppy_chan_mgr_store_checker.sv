// Slot server assertions, bound into every ppy_chan_mgr_store instance
module ppy_chan_mgr_store_checker
  import ppy_pkg::*;
#(
    parameter int NUM_CHANNELS = 48,
    parameter int INDEX_W = 6
) (
    input logic core_clk,
    input logic core_rst_n,

    input logic                        slot_read,
    input channel_t                    slot_channel,
    input logic     [NUM_CHANNELS-1:0] channel_running,
    input logic     [     INDEX_W-1:0] next_index,
    input logic                        fetch_ready,
    input logic                        swap_write,
    input channel_t                    swap_channel,
    input logic                        land_enable,
    input logic                        recfg_write,
    input logic                        wipe_write,
    input logic                        update_write
);

  default clocking @(posedge core_clk);
  endclocking
  default disable iff (!core_rst_n);

  channel_t served_channel;
  logic     served_valid;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      served_valid   <= 1'b0;
      served_channel <= '0;
    end else if (slot_read) begin
      served_valid   <= 1'b1;
      served_channel <= slot_channel;
    end
  end

  // A running channel's slot is answered from a completed prefetch of it
  slot_prefetched :
  assert property (slot_read && (slot_channel < CHAN_W'(NUM_CHANNELS))
                   && channel_running[INDEX_W'(slot_channel)]
                   |-> fetch_ready && (next_index == INDEX_W'(slot_channel)))
  else $error("slot of channel %0d read before its prefetch completed", slot_channel);

  // The new tcoh is taken from the slot register at a swap
  swap_of_served_channel :
  assert property (swap_write |-> served_valid && (swap_channel == served_channel))
  else $error("swap report for channel %0d outside its slot", swap_channel);

  // Bank and NCO RAMs have one write port each
  one_bank_write :
  assert property (!(land_enable && recfg_write) && !(wipe_write && (land_enable || recfg_write)))
  else $error("two of RECFG, TRK landing and a sync wipe wrote the bank RAM in one clock");

  one_nco_write :
  assert property (!(land_enable && update_write))
  else $error("loop update and TRK landing wrote the NCO RAM in one clock");

endmodule

bind ppy_chan_mgr_store ppy_chan_mgr_store_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .INDEX_W     (INDEX_W)
) u_store_checker (
    .core_clk       (core_clk),
    .core_rst_n     (core_rst_n),
    .slot_read      (corr_mgr_slot_read),
    .slot_channel   (corr_mgr_slot_channel),
    .channel_running(running_mask),
    .next_index     (next_index),
    .fetch_ready    (fetch_ready),
    .swap_write     (swap_write),
    .swap_channel   (swap.channel),
    .land_enable    (land_enable),
    .recfg_write    (cmd_write.recfg),
    .wipe_write     (wipe_write_valid),
    .update_write   (update_write)
);
