// Correlator schedule, latency and handshake assertions
// verilator lint_off SYNCASYNCNET
// The properties sample the asynchronous reset in disable iff, which is intended.
module ppy_correlator_checker
  import ppy_pkg::*;
  import ppy_corr_pkg::*;
#(
    parameter int NUM_CHANNELS = 48
) (
    input logic core_clk,
    input logic core_rst_n,

    input logic                ingress_corr_block_valid,
    input logic                block_active,
    input logic                corr_mgr_block_valid,
    input logic                corr_mgr_slot_read,
    input channel_t            corr_mgr_slot_channel,
    input logic                corr_mgr_slot_busy,
    input channel_t            corr_mgr_slot_busy_channel,
    input logic                corr_mgr_swap_valid,
    input swap_report_t        corr_mgr_swap,
    input logic                corr_code_prime_valid,
    input logic                corr_code_group_valid,
    input logic                corr_code_group_start,
    // verilator lint_off UNUSEDSIGNAL
    input code_group_t         corr_code_group,
    // verilator lint_on UNUSEDSIGNAL
    input logic                code_corr_replica_valid,
    input logic                corr_host_block_done,
    input logic         [13:0] corr_host_block_clocks,

    input logic  dump_emit,
    input logic  corr_loops_dump_valid,
    input logic  loops_corr_dump_ready,
    input dump_t corr_loops_dump,

    input logic    latch_emit,
    input logic    corr_host_record_valid,
    input logic    host_corr_record_ready,
    input record_t corr_host_record,

    input logic [SAMPLES_PER_WORD-1:0] group_epochs,

    input logic                               accum_load,
    input logic                               accum_valid,
    input logic        [   GROUP_INDEX_W-2:0] accum_group,
    input logic        [SAMPLES_PER_WORD-1:0] accum_epochs,
    input logic        [     GROUP_POS_W-1:0] epoch_position,
    input logic                               swap_applied,
    // verilator lint_off UNUSEDSIGNAL
    input slot_setup_t                        params,
    // verilator lint_on UNUSEDSIGNAL
    input logic                               writeback_valid,

    input logic                   slot_valid,
    input logic [SLOT_TIME_W-1:0] slot_time,
    input logic                   fetch_valid,
    input logic                   corr_ingress_read_en
);

  localparam channel_t LAST_CHANNEL = channel_t'(NUM_CHANNELS - 1);
  localparam int PRIME_LEAD = GROUP_OUT_CLOCK - PRIME_CLOCK;

  // Clocks since reset, so that $past never looks into reset
  logic [3:0] settle;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) settle <= '0;
    else if (settle != '1) settle <= settle + 1'b1;
  end

  // Registered port decodes
  a_slot_read_at_time_zero :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      corr_mgr_slot_read == (slot_valid && slot_time == '0))
  else $error("slot read register out of step with the slot time");

  a_slot_busy_window :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      corr_mgr_slot_busy == (slot_valid && slot_time <= SLOT_TIME_W'(BUSY_LAST_CLOCK)))
  else $error("busy register out of step with the slot time");

  a_ingress_read_in_window :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      corr_ingress_read_en |-> fetch_valid)
  else $error("ingress read outside the data groups");

  // Slot spacing
  logic [SLOT_TIME_W:0] since_read;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) since_read <= '0;
    else if (corr_mgr_slot_read) since_read <= (SLOT_TIME_W + 1)'(1);
    else if (since_read != '1) since_read <= since_read + 1'b1;
  end

  a_slot_length :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      corr_mgr_slot_read && corr_mgr_slot_channel != '0 |->
      since_read == (SLOT_TIME_W + 1)'(SLOT_CLOCKS))
  else $error("slot read %0d clocks after the previous one", since_read);

  channel_t last_read_channel;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) last_read_channel <= LAST_CHANNEL;
    else if (corr_mgr_slot_read) last_read_channel <= corr_mgr_slot_channel;
  end

  a_slot_order :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      corr_mgr_slot_read && corr_mgr_slot_channel != '0 |->
      corr_mgr_slot_channel == last_read_channel + 1'b1)
  else $error("slot of channel %0d after channel %0d", corr_mgr_slot_channel, last_read_channel);

  a_slot_missing :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      since_read == (SLOT_TIME_W + 1)'(SLOT_CLOCKS + 1) |-> last_read_channel == LAST_CHANNEL)
  else $error("no slot after channel %0d", last_read_channel);

  a_block_before_read :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      corr_mgr_slot_read && corr_mgr_slot_channel == '0 |-> settle > 4'd1 && $past(
      corr_mgr_block_valid
  ))
  else $error("first slot read without a block update one clock before");

  // Block budget
  logic [13:0] block_clocks;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) block_clocks <= '0;
    else if (ingress_corr_block_valid && !block_active) block_clocks <= '0;
    else if (block_active && block_clocks != '1) block_clocks <= block_clocks + 1'b1;
  end

  a_block_budget :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      block_active |-> block_clocks < 14'(BLOCK_BUDGET_CLOCKS))
  else $error("block still running after %0d clocks", BLOCK_BUDGET_CLOCKS);

  a_block_report :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      corr_host_block_done |-> corr_host_block_clocks <= 14'(BLOCK_BUDGET_CLOCKS))
  else $error("block took %0d clocks", corr_host_block_clocks);

  a_block_overrun :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ingress_corr_block_valid |-> !block_active)
  else $error("block arrived before the previous one finished");

  // Manager handshake
  a_read_is_busy :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      corr_mgr_slot_read |-> corr_mgr_slot_busy && corr_mgr_slot_busy_channel == corr_mgr_slot_channel)
  else $error("slot read outside its busy window");

  a_swap_is_busy :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      corr_mgr_swap_valid |-> corr_mgr_slot_busy && corr_mgr_slot_busy_channel == corr_mgr_swap.channel)
  else $error("swap report for channel %0d after its busy window", corr_mgr_swap.channel);

  // Code memory latency
  a_prime_lead :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      corr_code_group_valid && corr_code_group_start |->
      settle > 4'(PRIME_LEAD) && $past(
      corr_code_prime_valid, PRIME_LEAD
  ))
  else $error("slot started without a prime %0d clocks before", PRIME_LEAD);

  a_replica_latency :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      settle > 4'(CODE_LATENCY) |-> code_corr_replica_valid == $past(
      corr_code_group_valid, CODE_LATENCY
  ))
  else $error("replica valid out of step with the groups");

  // A period of at least a block leaves at most one epoch in a group
  a_one_epoch_per_group :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) corr_code_group_valid |-> $onehot0(
      group_epochs
  ))
  else $error("two code epochs in one group");

  // The code memory takes the previous group's wipe setting for the samples
  // before a group's epoch, so the setting may only change at an epoch.
  logic [1:0] last_group_wipe;

  always_ff @(posedge core_clk) begin
    if (corr_code_group_valid)
      last_group_wipe <= {corr_code_group.sec_wipe, corr_code_group.sec_polarity};
  end

  a_wipe_changes_at_epoch :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      corr_code_group_valid && !corr_code_group_start &&
      {corr_code_group.sec_wipe, corr_code_group.sec_polarity} != last_group_wipe |->
      group_epochs != '0)
  else $error("wipe setting changed in a group without a code epoch");

  // Output handshakes
  a_one_dump_pending :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      dump_emit |-> !(corr_loops_dump_valid && !loops_corr_dump_ready))
  else $error("dump produced while the previous one waits");

  a_dump_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      corr_loops_dump_valid && !loops_corr_dump_ready |=> corr_loops_dump_valid && $stable(
      corr_loops_dump
  ))
  else $error("dump changed while waiting");

  a_one_record_pending :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      latch_emit |-> !(corr_host_record_valid && !host_corr_record_ready))
  else $error("latch record produced while the previous one waits");

  a_record_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      corr_host_record_valid && !host_corr_record_ready |=> corr_host_record_valid && $stable(
      corr_host_record
  ))
  else $error("latch record changed while waiting");

  // The scout and the code NCO must agree on the block's first epoch
  logic epoch_seen;
  logic [SAMPLE_INDEX_W-1:0] epoch_sample;

  assign epoch_sample = {accum_group, epoch_position};

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) epoch_seen <= 1'b0;
    else if (accum_load) epoch_seen <= 1'b0;
    else if (accum_valid && params.run && accum_epochs != '0) epoch_seen <= 1'b1;
  end

  a_scout_first_epoch :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      accum_valid && params.run && accum_epochs != '0 && !epoch_seen |->
      params.first_epoch_valid && epoch_sample == params.first_epoch_sample)
  else
    $error(
        "channel %0d epoch at sample %0d, scout said %0d",
        params.channel,
        epoch_sample,
        params.first_epoch_sample
    );

  a_scout_epoch_found :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      writeback_valid && params.run && params.first_epoch_valid |-> epoch_seen)
  else $error("channel %0d: scout epoch never reached", params.channel);

  a_one_epoch_per_block :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      accum_valid && params.run && accum_epochs != '0 |-> !epoch_seen)
  else $error("channel %0d: second code epoch in one block", params.channel);

  a_swap_at_scout_epoch :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      swap_applied |-> epoch_sample == params.first_epoch_sample)
  else $error("swap applied away from the reported epoch");

  // The code memory streams one secondary code a slot, the one primed from
  // the active settings, so a swap may not bring in a wiped code of another
  // slot or length. No command sequence can write such a shadow.
  a_wiped_swap_keeps_secondary :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      swap_applied && params.shadow.code.sec_wipe |->
      params.shadow.code.sec_slot == params.active.code.sec_slot &&
      params.shadow.code.sec_len == params.active.code.sec_len)
  else
    $error("channel %0d: swap to a wiped secondary code of another slot or length", params.channel);

  c_wiped_swap :
  cover property (@(posedge core_clk) disable iff (!core_rst_n)
      swap_applied && params.active.code.sec_wipe && params.shadow.code.sec_wipe);

  logic unused_checker_inputs;
  assign unused_checker_inputs = ^corr_mgr_swap;

endmodule

bind ppy_correlator ppy_correlator_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_checker (
    .core_clk                  (core_clk),
    .core_rst_n                (core_rst_n),
    .ingress_corr_block_valid  (ingress_corr_block_valid),
    .block_active              (block_active),
    .corr_mgr_block_valid      (corr_mgr_block_valid),
    .corr_mgr_slot_read        (corr_mgr_slot_read),
    .corr_mgr_slot_channel     (corr_mgr_slot_channel),
    .corr_mgr_slot_busy        (corr_mgr_slot_busy),
    .corr_mgr_slot_busy_channel(corr_mgr_slot_busy_channel),
    .corr_mgr_swap_valid       (corr_mgr_swap_valid),
    .corr_mgr_swap             (corr_mgr_swap),
    .corr_code_prime_valid     (corr_code_prime_valid),
    .corr_code_group_valid     (corr_code_group_valid),
    .corr_code_group_start     (corr_code_group_start),
    .corr_code_group           (corr_code_group),
    .code_corr_replica_valid   (code_corr_replica_valid),
    .corr_host_block_done      (corr_host_block_done),
    .corr_host_block_clocks    (corr_host_block_clocks),
    .dump_emit                 (dump_emit),
    .corr_loops_dump_valid     (corr_loops_dump_valid),
    .loops_corr_dump_ready     (loops_corr_dump_ready),
    .corr_loops_dump           (corr_loops_dump),
    .latch_emit                (latch_emit),
    .corr_host_record_valid    (corr_host_record_valid),
    .host_corr_record_ready    (host_corr_record_ready),
    .corr_host_record          (corr_host_record),
    .group_epochs              (group_epochs),
    .accum_load                (accum_load),
    .accum_valid               (accum_valid),
    .accum_group               (accum_group[GROUP_INDEX_W-2:0]),
    .accum_epochs              (accum_epochs),
    .epoch_position            (epoch_position),
    .swap_applied              (swap_applied),
    .params                    (params),
    .writeback_valid           (writeback_valid),
    .slot_valid                (slot_valid),
    .slot_time                 (slot_time),
    .fetch_valid               (fetch_valid),
    .corr_ingress_read_en      (corr_ingress_read_en)
);

// verilator lint_on SYNCASYNCNET
