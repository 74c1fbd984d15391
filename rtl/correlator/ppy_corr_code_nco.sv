// Code NCO: per-sample chip, fraction, mask and secondary index for a slot
//
// The base loop moves the code state by eight samples a clock. Its wrap
// compare is the tightest loop in the correlator, so the four chip candidates
// (with and without the fraction carry, with and without the wrap) are formed
// from precomputed advance minus len while the 32-bit carry settles. Two
// pipeline stages then expand each base into the eight samples of its group,
// mark the code epochs and send the group to the code memory. An armed swap
// takes the shadow's secondary code, wipe and polarity at the slot's first
// epoch, where the secondary index restarts at 0 when the shadow says so.
module ppy_corr_code_nco
  import ppy_pkg::*;
  import ppy_corr_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    input logic        load,
    // The slot struct is shared by all stages and this one reads part of it.
    // verilator lint_off UNUSEDSIGNAL
    input slot_setup_t setup,
    // verilator lint_on UNUSEDSIGNAL
    input logic        swap_confirmed,

    output logic                               corr_code_group_valid,
    output logic                               corr_code_group_start,
    output code_group_t                        corr_code_group,
    output logic        [SAMPLES_PER_WORD-1:0] group_epochs,

    output code_end_t end_state
);

  localparam logic [GROUP_INDEX_W-1:0] LAST_GROUP = GROUP_INDEX_W'(GENERATED_GROUPS - 1);
  localparam logic [GROUP_INDEX_W-1:0] NEXT_BLOCK_GROUP = GROUP_INDEX_W'(DATA_GROUPS);
  localparam logic [GROUP_INDEX_W-1:0] LAST_DATA_GROUP = GROUP_INDEX_W'(DATA_GROUPS - 1);
  localparam logic [MASK33_W:0] MASK_PERIOD = (MASK33_W + 1)'(33);

  // Slot constants. The steps stay in the setup until our last group.
  logic [8:1][STEP_W-1:0] steps;
  logic [CHIP_W-1:0] code_len;
  logic [SEC_LEN_W-1:0] shadow_sec_len;
  logic shadow_wipe;
  logic shadow_polarity;
  logic sec_restart;
  logic signed [CHIP_W:0] wrap_low;
  logic signed [CHIP_W:0] wrap_high;
  logic [ADVANCE_W-1:0] advance_low;
  logic [ADVANCE_W-1:0] advance_high;

  always_ff @(posedge core_clk) begin
    if (load) begin
      code_len <= setup.active.code.code_len;
      shadow_sec_len <= setup.shadow.code.sec_len;
      shadow_wipe <= setup.shadow.code.sec_wipe;
      shadow_polarity <= setup.shadow.code.sec_polarity;
      sec_restart <= setup.sec_restart;
      wrap_low <= setup.wrap_low;
      wrap_high <= setup.wrap_high;
      advance_low <= setup.advance_low;
      advance_high <= setup.advance_high;
    end
  end

  assign steps = setup.code_steps;

  // Adds and compares are ripple-carry sums. The base loop has room for the
  // carry chain of its fraction add, because the chip candidates settle
  // while the carry ripples.
  function automatic logic [RIPPLE_W-1:0] add(logic [RIPPLE_W-1:0] a, logic [RIPPLE_W-1:0] b);
    return ripple_sum(a, b, 1'b0);
  endfunction

  function automatic logic [RIPPLE_W-1:0] subtract(logic [RIPPLE_W-1:0] a,
                                                   logic [RIPPLE_W-1:0] b);
    return ripple_sum(a, ~b, 1'b1);
  endfunction

  function automatic logic [MASK33_W-1:0] mask_add(logic [MASK33_W-1:0] mask,
                                                   logic [ADVANCE_W-1:0] advance);
    logic [RIPPLE_W-1:0] sum;
    logic [RIPPLE_W-1:0] over;
    sum  = add(RIPPLE_W'(mask), RIPPLE_W'(advance));
    over = subtract(sum, RIPPLE_W'(MASK_PERIOD));
    return over[RIPPLE_W-1] ? MASK33_W'(sum) : MASK33_W'(over);
  endfunction

  function automatic logic [SEC_LEN_W-1:0] sec_step(logic [SEC_LEN_W-1:0] index,
                                                    logic [SEC_LEN_W-1:0] length);
    logic [RIPPLE_W-1:0] next;
    logic [RIPPLE_W-1:0] over;
    next = ripple_sum(RIPPLE_W'(index), '0, 1'b1);
    over = subtract(next, RIPPLE_W'(length));
    return over[RIPPLE_W-1] ? SEC_LEN_W'(next) : '0;
  endfunction

  // Base loop
  logic                            base_valid;
  logic        [GROUP_INDEX_W-1:0] base_group;
  logic        [       CHIP_W-1:0] base_chip;
  logic        [  CODE_FRAC_W-1:0] base_frac;
  logic        [     MASK33_W-1:0] base_mask;
  logic        [    SEC_LEN_W-1:0] base_sec;
  logic                            start_epoch;

  // Secondary settings in force at the base sample, and the pending swap
  logic        [    SEC_LEN_W-1:0] sec_len;
  logic                            base_wipe;
  logic                            base_polarity;
  logic                            swap_armed;
  logic                            swap_start;
  logic                            swap_here;

  logic        [    CODE_FRAC_W:0] frac_sum;
  logic                            frac_carry;
  logic        [       CHIP_W-1:0] keep_low;
  logic        [       CHIP_W-1:0] keep_high;
  logic signed [         CHIP_W:0] wrapped_low;
  logic signed [         CHIP_W:0] wrapped_high;
  logic                            wrap_base;
  logic        [       CHIP_W-1:0] next_chip;
  logic        [     MASK33_W-1:0] next_mask;
  logic        [    SEC_LEN_W-1:0] next_sec;
  logic                            next_wipe;
  logic                            next_polarity;

  always_comb begin
    frac_sum = (CODE_FRAC_W + 1)'(add(RIPPLE_W'(base_frac), RIPPLE_W'(steps[8][CODE_FRAC_W-1:0])));
    frac_carry = frac_sum[CODE_FRAC_W];
    keep_low = CHIP_W'(add(RIPPLE_W'(base_chip), RIPPLE_W'(advance_low)));
    keep_high = CHIP_W'(add(RIPPLE_W'(base_chip), RIPPLE_W'(advance_high)));
    wrapped_low = (CHIP_W + 1)'(add(RIPPLE_W'(base_chip), RIPPLE_W'(wrap_low)));
    wrapped_high = (CHIP_W + 1)'(add(RIPPLE_W'(base_chip), RIPPLE_W'(wrap_high)));
    if (frac_carry) begin
      wrap_base = !wrapped_high[CHIP_W];
      next_chip = wrap_base ? CHIP_W'(wrapped_high) : keep_high;
      next_mask = wrap_base ? MASK33_W'(next_chip) : mask_add(base_mask, advance_high);
    end else begin
      wrap_base = !wrapped_low[CHIP_W];
      next_chip = wrap_base ? CHIP_W'(wrapped_low) : keep_low;
      next_mask = wrap_base ? MASK33_W'(next_chip) : mask_add(base_mask, advance_low);
    end
  end

  // A swap belongs to an epoch of this block's samples 0 to 1023. The step
  // into group 128 may wrap on sample 1024, which belongs to the next block,
  // so there we only swap when the scout found the epoch in this block.
  assign swap_start = setup.swap_armed && setup.state.epoch_at_start;
  assign swap_here = wrap_base && swap_armed &&
      (base_group < LAST_DATA_GROUP || (base_group == LAST_DATA_GROUP && swap_confirmed));

  always_comb begin
    if (swap_here && sec_restart) next_sec = '0;
    else if (wrap_base) next_sec = sec_step(base_sec, sec_len);
    else next_sec = base_sec;
    next_wipe = swap_here ? shadow_wipe : base_wipe;
    next_polarity = swap_here ? shadow_polarity : base_polarity;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      base_valid <= 1'b0;
      base_group <= '0;
    end else if (load) begin
      base_valid <= setup.run;
      base_group <= '0;
    end else if (base_valid) begin
      if (base_group == LAST_GROUP) base_valid <= 1'b0;
      base_group <= base_group + 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (load) begin
      base_chip <= setup.state.chip;
      base_frac <= setup.state.code_frac;
      base_mask <= setup.state.mask_index;
      base_sec <= (swap_start && setup.sec_restart) ? '0 : setup.state.sec_index;
      start_epoch <= setup.state.epoch_at_start;
      sec_len <= swap_start ? setup.shadow.code.sec_len : setup.active.code.sec_len;
      base_wipe <= swap_start ? setup.shadow.code.sec_wipe : setup.active.code.sec_wipe;
      base_polarity <= swap_start ? setup.shadow.code.sec_polarity : setup.active.code.sec_polarity;
      swap_armed <= setup.swap_armed && !setup.state.epoch_at_start;
    end else if (base_valid) begin
      base_chip <= next_chip;
      base_frac <= frac_sum[CODE_FRAC_W-1:0];
      base_mask <= next_mask;
      base_sec  <= next_sec;
      if (swap_here) sec_len <= shadow_sec_len;
      base_wipe <= next_wipe;
      base_polarity <= next_polarity;
      if (wrap_base) swap_armed <= 1'b0;
    end
  end

  // Stage 1: fraction sums and chip advance of samples 1 to 8
  logic                                               s1_valid;
  logic        [   GROUP_INDEX_W-1:0]                 s1_group;
  logic        [          CHIP_W-1:0]                 s1_chip;
  logic signed [            CHIP_W:0]                 s1_chip_minus_len;
  logic        [        MASK33_W-1:0]                 s1_mask;
  logic        [       SEC_LEN_W-1:0]                 s1_sec;
  logic        [       SEC_LEN_W-1:0]                 s1_sec_next;
  logic        [                 1:0]                 s1_wipe;
  logic        [                 1:0]                 s1_polarity;
  logic        [                 8:0][ ADVANCE_W-1:0] s1_advance;
  logic        [SAMPLES_PER_WORD-1:0][FRAC_TAP_W-1:0] s1_frac;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) s1_valid <= 1'b0;
    else s1_valid <= base_valid;
  end

  always_ff @(posedge core_clk) begin
    if (base_valid) begin
      s1_group <= base_group;
      s1_chip <= base_chip;
      s1_chip_minus_len <= (CHIP_W + 1)'(subtract(RIPPLE_W'(base_chip), RIPPLE_W'(code_len)));
      s1_mask <= base_mask;
      s1_sec <= base_sec;
      s1_sec_next <= next_sec;
      s1_wipe <= {next_wipe, base_wipe};
      s1_polarity <= {next_polarity, base_polarity};
      s1_advance[0] <= '0;
      s1_frac[0] <= base_frac[CODE_FRAC_W-1-:FRAC_TAP_W];
      for (int n = 1; n <= SAMPLES_PER_WORD; n++) begin
        logic [CODE_FRAC_W:0] sum;
        sum = (CODE_FRAC_W + 1)'(ripple_sum(RIPPLE_W'(base_frac),
                                            RIPPLE_W'(steps[n][CODE_FRAC_W-1:0]), 1'b0));
        s1_advance[n] <= ADVANCE_W'(ripple_sum(RIPPLE_W'(steps[n][STEP_W-1-:ADVANCE_W]), '0,
                                               sum[CODE_FRAC_W]));
        if (n < SAMPLES_PER_WORD) s1_frac[n] <= sum[CODE_FRAC_W-1-:FRAC_TAP_W];
      end
    end
  end

  // Stage 2: per-sample chip with wrap, mask index and epochs
  logic [                 8:0]               wrapped;
  logic [SAMPLES_PER_WORD-1:0][  CHIP_W-1:0] sample_chip;
  logic [SAMPLES_PER_WORD-1:0][MASK33_W-1:0] sample_mask;
  logic [SAMPLES_PER_WORD-1:0]               sample_epoch;
  logic                                      carried_epoch;

  always_comb begin
    for (int n = 0; n <= SAMPLES_PER_WORD; n++) begin
      logic [CHIP_W-1:0] keep;
      logic signed [CHIP_W:0] over;
      keep = CHIP_W'(add(RIPPLE_W'(s1_chip), RIPPLE_W'(s1_advance[n])));
      over = (CHIP_W + 1)'(add(RIPPLE_W'(s1_chip_minus_len), RIPPLE_W'(s1_advance[n])));
      wrapped[n] = !over[CHIP_W];
      if (n < SAMPLES_PER_WORD) begin
        sample_chip[n] = wrapped[n] ? CHIP_W'(over) : keep;
        sample_mask[n] = wrapped[n] ? MASK33_W'(over) : mask_add(s1_mask, s1_advance[n]);
      end
    end
    sample_epoch[0] = (s1_group == '0) ? start_epoch : carried_epoch;
    for (int n = 1; n < SAMPLES_PER_WORD; n++) sample_epoch[n] = wrapped[n] && !wrapped[n-1];
  end

  always_ff @(posedge core_clk) begin
    if (s1_valid) carried_epoch <= wrapped[8] && !wrapped[7];
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      corr_code_group_valid <= 1'b0;
      corr_code_group_start <= 1'b0;
      group_epochs <= '0;
    end else begin
      corr_code_group_valid <= s1_valid;
      corr_code_group_start <= s1_valid && s1_group == '0;
      group_epochs <= s1_valid ? sample_epoch : '0;
    end
  end

  always_ff @(posedge core_clk) begin
    if (s1_valid) begin
      corr_code_group.chip <= sample_chip;
      corr_code_group.mask_index <= sample_mask;
      corr_code_group.frac <= s1_frac;
      corr_code_group.sec_index <= s1_sec;
      corr_code_group.sec_index_next <= s1_sec_next;
      corr_code_group.wrap_mask <= wrapped[SAMPLES_PER_WORD-1:0];
      corr_code_group.sec_wipe <= s1_wipe[wrapped[SAMPLES_PER_WORD-1]];
      corr_code_group.sec_polarity <= s1_polarity[wrapped[SAMPLES_PER_WORD-1]];
    end
  end

  // State at the first sample of the next block
  always_ff @(posedge core_clk) begin
    if (base_valid && base_group == NEXT_BLOCK_GROUP) begin
      end_state.chip <= base_chip;
      end_state.code_frac <= base_frac;
      end_state.mask_index <= base_mask;
      end_state.sec_index <= base_sec;
    end
    if (s1_valid && s1_group == LAST_DATA_GROUP)
      end_state.epoch_at_start <= wrapped[8] && !wrapped[7];
  end

endmodule
