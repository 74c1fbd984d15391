// Accumulators, code epochs, coherent intervals and dumps
//
// Every group adds its five complex tap sums to the running interval. In a
// group with a code epoch the part before the epoch closes the code period,
// and when the period ends the interval (or a shadow swap lands on it) the
// sums go out as a dump and restart with the part from the epoch on. Samples
// before a channel's first epoch are not accumulated. Every epoch after the
// first also sends the prompt I sum of the period that just ended to the sync.
module ppy_corr_accum
  import ppy_pkg::*;
  import ppy_corr_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    input logic load,
    // The context and slot structs are shared by all stages and this one
    // reads part of them.
    // verilator lint_off UNUSEDSIGNAL
    input corr_ctx_t   start_state,
    input slot_setup_t params,
    // verilator lint_on UNUSEDSIGNAL

    input logic                                   group_valid,
    input logic       [   GROUP_INDEX_W-1:0]      group_index,
    input logic       [SAMPLES_PER_WORD-1:0]      group_epochs,
    input group_sum_t [        NUM_TAPS-1:0][1:0] group_sums,

    output logic  corr_loops_dump_valid,
    input  logic  loops_corr_dump_ready,
    output dump_t corr_loops_dump,
    output logic  dump_emit,

    output logic          corr_sync_prompt_valid,
    output epoch_prompt_t corr_sync_prompt,

    output logic                   swap_applied,
    output logic [GROUP_POS_W-1:0] epoch_position,

    output logic       done,
    output accum_end_t end_state
);

  localparam logic [GROUP_INDEX_W-1:0] LAST_GROUP = GROUP_INDEX_W'(DATA_GROUPS - 1);
  localparam int PROMPT_I = 0;

  // Channel state of the slot
  complex_sum_t [NUM_TAPS-1:0] sums;
  logic signed  [   ACC_W-1:0] period_prompt;
  generation_t                 generation;
  logic         [  TCOH_W-1:0] period_count;
  logic                        opened;
  logic                        swapped;
  logic                        gap_pending;
  logic                        first_of_gen;
  logic                        first_of_task;

  // Epoch decisions
  logic                        has_epoch;
  logic                        swap_here;
  logic                        period_last;
  logic                        close;
  logic                        emit_prompt;
  loop_cfg_t                   loop_now;
  logic         [  FREQ_W-1:0] ratio_now;
  logic                        wiped_now;

  always_comb begin
    epoch_position = '0;
    for (int n = 0; n < SAMPLES_PER_WORD; n++) begin
      if (group_epochs[n]) epoch_position = GROUP_POS_W'(n);
    end
  end

  assign has_epoch = group_valid && group_epochs != '0;
  assign swap_here = has_epoch && params.swap && !swapped;
  assign loop_now = swapped ? params.shadow.loop : params.active.loop;
  assign ratio_now = swapped ? params.shadow.carrier_ratio : params.active.carrier_ratio;
  assign wiped_now = swapped ? params.shadow.code.sec_wipe : params.active.code.sec_wipe;
  assign period_last = opened && period_count + 1'b1 == loop_now.tcoh_periods;
  assign close = has_epoch && (!opened || period_last || swap_here);
  assign dump_emit = params.run && has_epoch && opened && (period_last || swap_here);
  assign emit_prompt = params.run && has_epoch && opened;
  assign swap_applied = params.run && swap_here;

  function automatic logic signed [ACC_W-1:0] add_group(logic signed [ACC_W-1:0] sum,
                                                        logic signed [GROUP_SUM_W-1:0] part);
    return ACC_W'(ripple_sum(RIPPLE_W'(sum), RIPPLE_W'(part), 1'b0));
  endfunction

  function automatic logic signed [ACC_W-1:0] trailing_part(group_sum_t group);
    logic signed [GROUP_SUM_W-1:0] trailing;
    trailing = GROUP_SUM_W'(ripple_sum(RIPPLE_W'(group.total), ~RIPPLE_W'(group.leading), 1'b1));
    return ACC_W'(trailing);
  endfunction

  // Sums. One adder per sum serves both cases: a closing group adds its
  // leading part for the dump and restarts from the trailing part, any other
  // group adds its total.
  complex_sum_t [NUM_TAPS-1:0] sums_added;
  logic signed  [   ACC_W-1:0] prompt_added;

  always_comb begin
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      sums_added[tap].i = add_group(sums[tap].i, close ? group_sums[tap][0].leading :
                                                         group_sums[tap][0].total);
      sums_added[tap].q = add_group(sums[tap].q, close ? group_sums[tap][1].leading :
                                                         group_sums[tap][1].total);
    end
    prompt_added = add_group(period_prompt, has_epoch ? group_sums[TAP_P][PROMPT_I].leading :
                                                        group_sums[TAP_P][PROMPT_I].total);
  end

  always_ff @(posedge core_clk) begin
    if (load) begin
      sums <= start_state.sums;
      period_prompt <= start_state.period_prompt;
    end else if (group_valid) begin
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        if (close) begin
          sums[tap].i <= trailing_part(group_sums[tap][0]);
          sums[tap].q <= trailing_part(group_sums[tap][1]);
        end else if (opened) begin
          sums[tap] <= sums_added[tap];
        end
      end
      if (has_epoch) period_prompt <= trailing_part(group_sums[TAP_P][PROMPT_I]);
      else if (opened) period_prompt <= prompt_added;
    end
  end

  // Period, interval and generation state
  always_ff @(posedge core_clk) begin
    if (load) begin
      generation <= start_state.generation;
      period_count <= start_state.period_count;
      opened <= start_state.opened;
      swapped <= 1'b0;
      gap_pending <= start_state.gap_pending;
      first_of_gen <= start_state.first_of_gen;
      first_of_task <= start_state.first_of_task;
    end else if (has_epoch) begin
      opened <= 1'b1;
      period_count <= close ? '0 : period_count + 1'b1;
      if (dump_emit) begin
        gap_pending   <= 1'b0;
        first_of_gen  <= 1'b0;
        first_of_task <= 1'b0;
      end
      if (swap_here) begin
        swapped <= 1'b1;
        generation <= generation + 1'b1;
        first_of_gen <= 1'b1;
      end
    end
  end

  // Dump
  dump_t dump_next;

  always_comb begin
    dump_next = '0;
    dump_next.sums = sums_added;

    // An epoch on the block's first sample closes an interval whose last
    // sample used the previous block's words.
    if (group_index == '0 && epoch_position == '0) begin
      dump_next.code_rate = params.state.last_code_rate;
      dump_next.carrier_freq = params.state.last_carrier_freq;
    end else begin
      dump_next.code_rate = params.code_rate;
      dump_next.carrier_freq = params.carrier_freq;
    end

    dump_next.next_tcoh_samples = swap_here ? params.shadow.loop.tcoh_samples : loop_now.tcoh_samples;
    dump_next.early_spacing = swapped ? params.shadow.early_spacing : params.active.early_spacing;
    dump_next.loop = loop_now;
    dump_next.carrier_ratio = ratio_now;
    dump_next.code_len = swapped ? params.shadow.code.code_len : params.active.code.code_len;
    dump_next.modulation = swapped ? params.shadow.code.modulation : params.active.code.modulation;
    dump_next.flags[FLAG_FIRST_OF_GEN] = first_of_gen;
    dump_next.flags[FLAG_TRUNCATED] = swap_here && !period_last;
    dump_next.flags[FLAG_GAP] = gap_pending;
    dump_next.flags[FLAG_WIPED] = wiped_now;
    dump_next.flags[FLAG_FIRST_OF_TASK] = first_of_task;
    dump_next.epoch_time = {params.block, group_index[GROUP_INDEX_W-2:0], epoch_position};
    dump_next.generation = generation;
    dump_next.task_id = params.state.task_id;
    dump_next.channel = params.channel;
  end

  // The loops take every dump at once in normal operation. A dump that
  // finds the previous one still waiting is dropped and the checker fails.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) corr_loops_dump_valid <= 1'b0;
    else if (dump_emit) corr_loops_dump_valid <= 1'b1;
    else if (loops_corr_dump_ready) corr_loops_dump_valid <= 1'b0;
  end

  always_ff @(posedge core_clk) begin
    if (dump_emit && (!corr_loops_dump_valid || loops_corr_dump_ready)) begin
      corr_loops_dump <= dump_next;
    end
  end

  // Sync prompt. The block, task and channel come from the slot parameters,
  // which hold until the next slot's datapath starts.
  logic signed [ACC_W-1:0] prompt_i;
  logic [GROUP_INDEX_W-2:0] prompt_group;
  logic [GROUP_POS_W-1:0] prompt_position;
  generation_t prompt_generation;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) corr_sync_prompt_valid <= 1'b0;
    else corr_sync_prompt_valid <= emit_prompt;
  end

  always_ff @(posedge core_clk) begin
    if (emit_prompt) begin
      prompt_i <= prompt_added;
      prompt_group <= group_index[GROUP_INDEX_W-2:0];
      prompt_position <= epoch_position;
      prompt_generation <= generation;
    end
  end

  always_comb begin
    corr_sync_prompt.prompt_i = prompt_i;
    corr_sync_prompt.epoch_time = {params.block, prompt_group, prompt_position};
    corr_sync_prompt.generation = prompt_generation;
    corr_sync_prompt.task_id = params.state.task_id;
    corr_sync_prompt.channel = params.channel;
  end

  // Slot end
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) done <= 1'b0;
    else done <= group_valid && group_index == LAST_GROUP;
  end

  assign end_state.sums = sums;
  assign end_state.period_prompt = period_prompt;
  assign end_state.generation = generation;
  assign end_state.period_count = period_count;
  assign end_state.opened = opened;
  assign end_state.gap_pending = gap_pending;
  assign end_state.first_of_gen = first_of_gen;
  assign end_state.first_of_task = first_of_task;

endmodule
