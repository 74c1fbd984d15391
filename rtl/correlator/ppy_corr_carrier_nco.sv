// Carrier NCO: wipe table index of every sample and the block's end phase
//
// The base phase moves by 8 x freq a clock and each sample adds its own
// precomputed n x freq, so the sample loop has no multiplier. The cycle count
// takes the carry of the base add one clock later, which keeps each stage to
// one 32-bit add.
module ppy_corr_carrier_nco
  import ppy_pkg::*;
  import ppy_corr_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    input logic load,
    input logic index_enable,
    // The slot struct is shared by all stages and this one reads part of it.
    // verilator lint_off UNUSEDSIGNAL
    input slot_setup_t setup,
    // verilator lint_on UNUSEDSIGNAL

    output logic [SAMPLES_PER_WORD-1:0][TABLE_INDEX_W-1:0] phase_index,

    output logic [PHASE_W-1:0] end_phase,
    output logic [CYCLE_W-1:0] end_cycles
);

  localparam logic [GROUP_INDEX_W-1:0] LAST_GROUP = GROUP_INDEX_W'(DATA_GROUPS - 1);

  logic [              8:1][PHASE_W-1:0] steps;
  logic                                  base_valid;
  logic [GROUP_INDEX_W-1:0]              base_group;
  logic [      PHASE_W-1:0]              base_phase;
  logic [      CYCLE_W-1:0]              cycles;
  logic                                  step_taken;
  logic                                  step_carry;
  logic [        PHASE_W:0]              phase_sum;
  logic [      CYCLE_W-1:0]              cycle_step;

  // The steps stay in the setup until our last group
  assign steps = setup.carrier_steps;

  // Upper word of the sign-extended 8 x freq
  assign cycle_step = {{(CYCLE_W - 3) {steps[1][PHASE_W-1]}}, steps[1][PHASE_W-1-:3]};
  assign phase_sum = (PHASE_W + 1)'(ripple_sum(RIPPLE_W'(base_phase), RIPPLE_W'(steps[8]), 1'b0));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      base_valid <= 1'b0;
      base_group <= '0;
      step_taken <= 1'b0;
    end else begin
      step_taken <= base_valid;
      if (load) begin
        base_valid <= 1'b1;
        base_group <= '0;
      end else if (base_valid) begin
        if (base_group == LAST_GROUP) base_valid <= 1'b0;
        base_group <= base_group + 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (load) begin
      base_phase <= setup.state.carrier_phase;
      cycles <= setup.state.cycle_count;
    end else begin
      if (base_valid) begin
        base_phase <= phase_sum[PHASE_W-1:0];
        step_carry <= phase_sum[PHASE_W];
      end
      if (step_taken) begin
        cycles <= CYCLE_W'(ripple_sum(RIPPLE_W'(cycles), RIPPLE_W'(cycle_step), step_carry));
      end
    end
  end

  // Table index of each sample, on the wipe's gated clock
  logic index_clk;

  ppy_clock_gate u_index_gate (
      .clk        (core_clk),
      .enable     (index_enable),
      .test_enable(1'b0),
      .gated_clk  (index_clk)
  );

  always_ff @(posedge index_clk) begin
    phase_index[0] <= base_phase[PHASE_W-1-:TABLE_INDEX_W];
    for (int n = 1; n < SAMPLES_PER_WORD; n++) begin
      phase_index[n] <= TABLE_INDEX_W'(ripple_sum(RIPPLE_W'(base_phase), RIPPLE_W'(steps[n]), 1'b0)
                                       >> (PHASE_W - TABLE_INDEX_W));
    end
  end

  assign end_phase  = base_phase;
  assign end_cycles = cycles;

endmodule
