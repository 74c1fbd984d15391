// Peak scanner and peak list
//
// After each pass the scanner reads the finished bank in lane order, forms
// the cell values (both halves summed in sideband mode) and tracks each
// cell's folded phase and replica phase. Local maxima go to the list of four
// peaks, whose update takes two clocks. Candidates leave at least two clocks
// apart, so a candidate never meets a list that its predecessor is still
// changing.
module ppy_search_peaks
  import ppy_pkg::*;
  import ppy_search_pkg::*;
#(
    parameter  int NUM_LANES = 512,
    localparam int LANE_W    = $clog2(NUM_LANES)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Search constants
    input logic                       sideband,
    input logic [                2:0] spc,
    input logic [PHASE_SAMPLES_W-1:0] folded_phases,
    input logic [PHASE_SAMPLES_W-1:0] first_phase,
    input logic [         CHIP_W-1:0] first_chip,
    input logic [    CODE_FRAC_W-1:0] first_frac,
    input logic [         CHIP_W-1:0] code_len,

    // Pass to scan
    input  logic              scan_start,
    input  logic              scan_bank,
    input  logic [ BIN_W-1:0] scan_bin,
    input  logic              scan_new_bin,
    input  logic [  LANE_W:0] scan_cells,
    input  logic [RATE_W-1:0] scan_rate,
    output logic              scan_busy,

    // Bank reads
    output logic                     read_valid,
    output logic                     read_bank,
    output logic [       LANE_W-1:0] read_lane,
    input  logic [NONCOHERENT_W-1:0] read_data,

    // Results
    input  logic                     sort,
    output peak_t [   NUM_PEAKS-1:0] peaks,
    output logic  [     NOISE_W-1:0] noise_sum,
    output logic  [CELL_COUNT_W-1:0] cell_count
);

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } cell_tag_t;

  typedef struct packed {
    logic                       valid;
    logic [NONCOHERENT_W-1:0]   value;
    logic [PHASE_SAMPLES_W-1:0] phase;
    logic                       wrapped;
    logic [CHIP_W-1:0]          chip;
    logic [CODE_FRAC_W-1:0]     frac;
  } candidate_t;

  // Read sequencing
  logic scanning_q;
  logic second_half_q;
  logic [LANE_W:0] cell_index_q;
  logic [LANE_W:0] cells_q;
  logic bank_q;
  logic [BIN_W-1:0] bin_q;
  logic [RATE_W-1:0] rate_q;
  logic [PHASE_SAMPLES_W-1:0] phase_q;
  logic wrapped_q;
  logic [CHIP_W-1:0] chip_q;
  logic [CODE_FRAC_W-1:0] frac_q;
  logic [CODE_FRAC_W-1:0] ahead_frac_q;
  logic [1:0] ahead_carry_q;
  logic issue_cell;
  logic [CODE_FRAC_W+1:0] next_ahead;
  logic [CODE_FRAC_W+1:0] start_ahead;

  cell_tag_t issue_tag;
  cell_tag_t tag1_q;
  cell_tag_t tag2_q;
  logic [NONCOHERENT_W-1:0] low_half_q;
  logic [NONCOHERENT_W:0] pair_sum;
  logic [NONCOHERENT_W-1:0] read_value;
  logic [NONCOHERENT_W-1:0] cell_value;
  logic cell_valid;

  // Local maxima
  logic held_q;
  logic held_last_q;
  logic held_left_ok_q;
  candidate_t held_cell_q;
  candidate_t arriving;
  candidate_t candidate;

  // List update
  peak_t [NUM_PEAKS-1:0] list_q;
  peak_t decide_q;
  logic decide_valid_q;
  logic [NUM_PEAKS-1:0] bin_close_q;
  logic [NUM_PEAKS-1:0] greater_q;
  logic [PHASE_SAMPLES_W-1:0] distance_q[NUM_PEAKS];
  logic [1:0] smallest_q;
  logic [NUM_PEAKS-1:0] empty_q;

  logic [NOISE_W:0] noise_next;

  // Sort
  logic sorting_q;
  logic [2:0] sort_step_q;
  logic [1:0] sort_pair;
  logic sort_swap;

  assign scan_busy   = scanning_q || tag1_q.valid || tag2_q.valid || held_q || decide_valid_q;
  assign issue_cell  = scanning_q && (!sideband || second_half_q);

  // Folded and replica phase of the next cell to arrive, with the fraction
  // kept one cell ahead. They step as each cell value arrives rather than as
  // it is read, so they need not travel with the read.
  assign next_ahead  = {2'b0, ahead_frac_q} + (CODE_FRAC_W + 2)'(rate_q);
  assign start_ahead = {2'b0, first_frac} + (CODE_FRAC_W + 2)'(scan_rate);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scanning_q <= 1'b0;
      second_half_q <= 1'b0;
      cell_index_q <= '0;
    end else if (clear) begin
      scanning_q <= 1'b0;
      second_half_q <= 1'b0;
    end else if (scan_start) begin
      scanning_q <= scan_cells != '0;
      second_half_q <= 1'b0;
      cell_index_q <= '0;
    end else if (scanning_q) begin
      second_half_q <= sideband && !second_half_q;
      if (issue_cell) begin
        cell_index_q <= cell_index_q + 1'b1;
        if (cell_index_q + 1'b1 == cells_q) scanning_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_start) begin
      cells_q <= scan_cells;
      bank_q  <= scan_bank;
      bin_q   <= scan_bin;
      rate_q  <= scan_rate;
      if (scan_new_bin) begin
        phase_q <= first_phase;
        wrapped_q <= 1'b0;
        chip_q <= first_chip;
        frac_q <= first_frac;
        ahead_frac_q <= start_ahead[CODE_FRAC_W-1:0];
        ahead_carry_q <= start_ahead[CODE_FRAC_W+:2];
      end
    end else if (cell_valid) begin
      phase_q <= (phase_q + 1'b1 == folded_phases) ? '0 : phase_q + 1'b1;
      if (phase_q + 1'b1 == folded_phases) wrapped_q <= 1'b1;
      chip_q <= step_chip(chip_q, ahead_carry_q, code_len);
      frac_q <= ahead_frac_q;
      ahead_frac_q <= next_ahead[CODE_FRAC_W-1:0];
      ahead_carry_q <= next_ahead[CODE_FRAC_W+:2];
    end
  end

  // In sideband mode the lower half is read first, then the upper half
  assign read_valid = scanning_q;
  assign read_bank = bank_q;
  assign read_lane = LANE_W'(cell_index_q) + ((sideband && second_half_q) ?
      LANE_W'(NUM_LANES / 2) : '0);

  assign issue_tag = '{
          valid: issue_cell,
          first: cell_index_q == '0,
          last: cell_index_q + 1'b1 == cells_q
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag1_q <= '0;
      tag2_q <= '0;
    end else if (clear) begin
      tag1_q <= '0;
      tag2_q <= '0;
    end else begin
      tag1_q <= issue_tag;
      tag2_q <= tag1_q;
    end
  end

  // Cell values
  always_ff @(posedge clk) begin
    low_half_q <= read_data;
  end

  assign pair_sum = {1'b0, low_half_q} + {1'b0, read_data};
  assign read_value = !sideband ? read_data : pair_sum[NONCOHERENT_W] ? '1 :
      pair_sum[NONCOHERENT_W-1:0];

  // Registered, so the sideband sum and the neighbour compares sit in
  // separate clocks
  always_ff @(posedge clk) begin
    cell_value <= read_value;
  end

  assign cell_valid = tag2_q.valid;

  assign arriving = '{
          valid: cell_valid,
          value: cell_value,
          phase: phase_q,
          wrapped: wrapped_q,
          chip: chip_q,
          frac: frac_q
      };

  // A cell is a local maximum when it is above its left neighbour and not
  // below its right one. The last cell has no right neighbour, but it is
  // still held for one clock. Sending it at once would put it one clock
  // behind a maximum two cells before it, whose list update is then still
  // in flight, and the near test would miss that peak.
  always_comb begin
    candidate = '0;
    if (cell_valid && held_q && held_left_ok_q && held_cell_q.value >= cell_value) begin
      candidate = held_cell_q;
    end
    if (held_q && held_last_q && held_left_ok_q) begin
      candidate = held_cell_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      held_last_q <= 1'b0;
      held_left_ok_q <= 1'b0;
    end else if (clear) begin
      held_q <= 1'b0;
      held_last_q <= 1'b0;
    end else if (cell_valid) begin
      held_q <= 1'b1;
      held_last_q <= tag2_q.last;
      held_left_ok_q <= tag2_q.first || !held_q || cell_value > held_cell_q.value;
    end else if (held_last_q) begin
      held_q <= 1'b0;
      held_last_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cell_valid) held_cell_q <= arriving;
  end

  // Noise sum and cell count
  assign noise_next = {1'b0, noise_sum} + (NOISE_W + 1)'(cell_value);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_sum  <= '0;
      cell_count <= '0;
    end else if (clear) begin
      noise_sum  <= '0;
      cell_count <= '0;
    end else if (cell_valid) begin
      noise_sum  <= noise_next[NOISE_W] ? '1 : noise_next[NOISE_W-1:0];
      cell_count <= cell_count + 1'b1;
    end
  end

  // List update, first clock: distances and comparisons
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) decide_valid_q <= 1'b0;
    else decide_valid_q <= candidate.valid && !clear;
  end

  always_ff @(posedge clk) begin
    decide_q <= '{
        valid: 1'b1,
        bin: bin_q,
        phase: candidate.phase,
        wrapped: candidate.wrapped,
        value: candidate.value,
        chip: candidate.chip,
        frac: candidate.frac
    };
    for (int slot = 0; slot < NUM_PEAKS; slot++) begin
      logic [BIN_W:0] bin_gap;
      logic [PHASE_SAMPLES_W:0] phase_gap;
      bin_gap   = {1'b0, bin_q} - {1'b0, list_q[slot].bin};
      phase_gap = {1'b0, candidate.phase} - {1'b0, list_q[slot].phase};
      bin_close_q[slot] <= list_q[slot].valid &&
          ((bin_gap == '0) || (bin_gap == (BIN_W + 1)'(1)) || (bin_gap == '1));
      distance_q[slot] <= phase_gap[PHASE_SAMPLES_W] ? PHASE_SAMPLES_W'(-phase_gap) :
          PHASE_SAMPLES_W'(phase_gap);
      greater_q[slot] <= candidate.value > list_q[slot].value;
      empty_q[slot] <= !list_q[slot].valid;
    end
    smallest_q <= smallest_slot(list_q);
  end

  // Smallest value, the higher slot among equals
  function automatic logic [1:0] smallest_slot(peak_t [NUM_PEAKS-1:0] list);
    logic [1:0] low_pair;
    logic [1:0] high_pair;
    low_pair  = (list[1].value <= list[0].value) ? 2'd1 : 2'd0;
    high_pair = (list[3].value <= list[2].value) ? 2'd3 : 2'd2;
    return (list[high_pair].value <= list[low_pair].value) ? high_pair : low_pair;
  endfunction

  // Second clock: near test and the update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_PEAKS; slot++) list_q[slot].valid <= 1'b0;
    end else if (clear) begin
      for (int slot = 0; slot < NUM_PEAKS; slot++) list_q[slot].valid <= 1'b0;
    end else if (sorting_q) begin
      // Each slot takes only from its neighbours, so no slot needs a read of
      // the whole list
      if (sort_swap) begin
        case (sort_pair)
          2'd0: begin
            list_q[0] <= list_q[1];
            list_q[1] <= list_q[0];
          end
          2'd1: begin
            list_q[1] <= list_q[2];
            list_q[2] <= list_q[1];
          end
          default: begin
            list_q[2] <= list_q[3];
            list_q[3] <= list_q[2];
          end
        endcase
      end
    end else if (decide_valid_q) begin
      logic [NUM_PEAKS-1:0] near;
      logic found;
      logic [1:0] target;
      logic take;
      for (int slot = 0; slot < NUM_PEAKS; slot++) begin
        near[slot] = bin_close_q[slot] && ((distance_q[slot] <= PHASE_SAMPLES_W'(spc)) ||
            (distance_q[slot] >= folded_phases - PHASE_SAMPLES_W'(spc)));
      end
      found  = 1'b0;
      target = '0;
      take   = 1'b0;
      for (int slot = NUM_PEAKS - 1; slot >= 0; slot--) begin
        if (near[slot]) begin
          found  = 1'b1;
          target = 2'(slot);
          take   = greater_q[slot];
        end
      end
      if (!found) begin
        for (int slot = NUM_PEAKS - 1; slot >= 0; slot--) begin
          if (empty_q[slot]) begin
            found  = 1'b1;
            target = 2'(slot);
            take   = 1'b1;
          end
        end
      end
      if (!found) begin
        target = smallest_q;
        take   = greater_q[smallest_q];
      end
      if (take) begin
        list_q[target] <= decide_q;
      end
    end
  end

  // Stable sort by value, largest first, as a bubble sort of six
  // compare-and-swap steps on neighbouring slots, one a clock. The post-passes
  // first read the list after their offset products, long after it ends.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sorting_q   <= 1'b0;
      sort_step_q <= '0;
    end else if (clear) begin
      sorting_q <= 1'b0;
    end else if (sort) begin
      sorting_q   <= 1'b1;
      sort_step_q <= '0;
    end else if (sorting_q) begin
      sort_step_q <= sort_step_q + 1'b1;
      if (sort_step_q == 3'd5) sorting_q <= 1'b0;
    end
  end

  always_comb begin
    case (sort_step_q)
      3'd1, 3'd4: sort_pair = 2'd1;
      3'd2: sort_pair = 2'd2;
      default: sort_pair = 2'd0;
    endcase
  end

  assign sort_swap = list_q[sort_pair+1'b1].valid &&
      (!list_q[sort_pair].valid || list_q[sort_pair+1'b1].value > list_q[sort_pair].value);

  assign peaks = list_q;

endmodule
