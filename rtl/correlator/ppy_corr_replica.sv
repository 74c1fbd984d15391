// Replica window and tap selection
//
// Replica groups from the code memory shift through a window of nine groups,
// four either side of the group being correlated, so every tap up to 31
// samples away is a plain bit select. Before a slot's first replica arrives
// the window is loaded with the 31 replica samples that the channel's
// previous block left in its context, and after the last data group the same
// 31 samples of this block are handed back for the context.
module ppy_corr_replica
  import ppy_pkg::*;
  import ppy_corr_pkg::*;
(
    input logic core_clk,

    input logic [SAMPLES_PER_WORD-1:0] code_corr_replica,

    input logic                 window_load,
    input logic [HISTORY_W-1:0] history_in,

    input logic                        select_valid,
    input logic [   GROUP_INDEX_W-1:0] select_group,
    input logic [       SPACING_W-1:0] early_old,
    input logic [       SPACING_W-1:0] very_early_old,
    input logic [       SPACING_W-1:0] early_new,
    input logic [       SPACING_W-1:0] very_early_new,
    input logic [SAMPLES_PER_WORD-1:0] new_spacing,

    output logic [ NUM_TAPS-1:0][SAMPLES_PER_WORD-1:0] tap_bits,
    output logic [HISTORY_W-1:0]                       history_out
);

  localparam logic [GROUP_INDEX_W-1:0] LAST_GROUP = GROUP_INDEX_W'(DATA_GROUPS - 1);

  // Window of nine groups, bit j is sample 8g - 32 + j of group g. Bit 0 is
  // one sample older than the latest tap reaches, so nothing reads it.
  // verilator lint_off UNUSEDSIGNAL
  logic [WINDOW_W-1:0] window;
  // verilator lint_on UNUSEDSIGNAL

  // The window shifts every clock. Replica bits outside a running slot are
  // never selected, so the replica valid only matters to the checker.
  always_ff @(posedge core_clk) begin
    if (window_load) begin
      window[WINDOW_W-1-:HISTORY_W+1] <= {history_in, 1'b0};
    end else begin
      window <= {code_corr_replica, window[WINDOW_W-1:SAMPLES_PER_WORD]};
    end
  end

  // Tap selection. Each spacing picks an eight-bit slice of the window, so
  // the old and new spacings need one shifter each, and every sample then
  // takes the slice of its own spacing.
  localparam int REGION_W = SAMPLES_PER_WORD + MAX_SPACING;

  // The late side shifts by 31 - spacing, which is the inverted spacing
  logic [REGION_W-1:0] early_region;
  logic [REGION_W-1:0] late_region;

  assign early_region = window[WINDOW_CENTRE+:REGION_W];
  assign late_region  = window[WINDOW_CENTRE-MAX_SPACING+:REGION_W];

  function automatic logic [SAMPLES_PER_WORD-1:0] slice(logic [REGION_W-1:0] region,
                                                       logic [SPACING_W-1:0] shift);
    return SAMPLES_PER_WORD'(region >> shift);
  endfunction

  logic [1:0][NUM_TAPS-1:0][SAMPLES_PER_WORD-1:0] slices;

  always_comb begin
    slices[0][TAP_VE] = slice(early_region, very_early_old);
    slices[0][TAP_E]  = slice(early_region, early_old);
    slices[0][TAP_P]  = window[WINDOW_CENTRE+:SAMPLES_PER_WORD];
    slices[0][TAP_L]  = slice(late_region, ~early_old);
    slices[0][TAP_VL] = slice(late_region, ~very_early_old);
    slices[1][TAP_VE] = slice(early_region, very_early_new);
    slices[1][TAP_E]  = slice(early_region, early_new);
    slices[1][TAP_P]  = window[WINDOW_CENTRE+:SAMPLES_PER_WORD];
    slices[1][TAP_L]  = slice(late_region, ~early_new);
    slices[1][TAP_VL] = slice(late_region, ~very_early_new);
  end

  // Every clock like the wipe
  always_ff @(posedge core_clk) begin
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      for (int n = 0; n < SAMPLES_PER_WORD; n++) begin
        tap_bits[tap][n] <= slices[new_spacing[n]][tap][n];
      end
    end
  end

  // Samples 993 to 1023 for the next block's late taps
  always_ff @(posedge core_clk) begin
    if (select_valid && select_group == LAST_GROUP) begin
      history_out <= window[WINDOW_CENTRE+SAMPLES_PER_WORD-1-:HISTORY_W];
    end
  end

endmodule
