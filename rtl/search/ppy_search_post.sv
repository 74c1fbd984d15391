// Search post-passes: fold unfolding, Doppler refinement and the handoff
//
// Once the peak list is sorted, this unit works out each valid peak's bin
// words with its own serial multiplier, then asks the sequencer for one
// unfolding pass per peak (fold 2 and 4) and one refinement pass for all
// peaks. It sets the lane split, the segment carriers and the replica streams
// of each pass and picks the winning lanes from the finished sums as the power
// unit writes them. Last, it computes the handoff phase and Doppler per peak.
module ppy_search_post
  import ppy_pkg::*;
  import ppy_search_pkg::*;
#(
    parameter  int NUM_LANES = 512,
    localparam int LANE_W    = $clog2(NUM_LANES)
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    input  logic                     start,
    output logic                     done,
    // Only some fields of the job are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_job_t                 job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  peak_t    [NUM_PEAKS-1:0] peaks,

    // Shared serial multiplier
    output logic                            mul_start,
    output logic signed [       RATE_W-1:0] mul_a,
    output logic        [             31:0] mul_b,
    input  logic                            mul_idle,
    input  logic                            mul_done,
    input  logic signed [MUL_PRODUCT_W-1:0] mul_product,

    // Pass requests and the setup of the requested pass
    output logic                              active,
    output logic                              refine,
    output logic                              run_pass,
    input  logic                              bank_done,
    input  logic                              bank_done_index,
    output lane_split_t                       split,
    output logic                              carrier_write,
    output logic                              carrier_all,
    output logic        [      SEGMENT_W-1:0] carrier_segment,
    output logic        [         FREQ_W-1:0] carrier_word,
    output logic        [         CHIP_W-1:0] stream_chip    [NUM_STREAMS],
    output logic        [    CODE_FRAC_W-1:0] stream_frac    [NUM_STREAMS],
    output logic        [         RATE_W-1:0] stream_rate    [NUM_STREAMS],
    output logic        [PHASE_SAMPLES_W-1:0] preload_count,

    // Finished lane sums of the running post-pass
    input logic                     final_valid,
    input logic [       LANE_W-1:0] final_lane,
    input logic [NONCOHERENT_W-1:0] final_sum,

    // Cells of the finished refinement pass, read back from the sum banks
    output logic                     cell_read,
    output logic                     cell_bank,
    output logic [       LANE_W-1:0] cell_lane,
    input  logic [NONCOHERENT_W-1:0] cell_data,

    // Record fields and handoff
    output logic [PHASE_SAMPLES_W-1:0] resolved_phase [NUM_PEAKS],
    output logic [       OFFSET_W-1:0] offset         [NUM_PEAKS],
    output logic [  CODE_REFINE_W-1:0] code_refine    [NUM_PEAKS],
    output logic                       handoff_write,
    output logic [                1:0] handoff_peak,
    output logic [         CHIP_W-1:0] handoff_chip,
    output logic [    CODE_FRAC_W-1:0] handoff_frac,
    output logic [         FREQ_W-1:0] handoff_doppler
);

  localparam int WIDE_W = 64;
  localparam int REDUCE_W = PHASE_SAMPLES_W + LANE_W + 4;
  localparam int REFINE_LOG = LANE_W - 4;
  localparam int RANGES = NUM_PEAKS;

  typedef enum logic [4:0] {
    P_IDLE,
    P_OFFSET_TRIPLE,
    P_OFFSET_WORDS,
    P_OFFSET_CARRIER,
    P_DOPPLER,
    P_CARRIER,
    P_CODE,
    P_RATE,
    P_STREAM_BASE,
    P_REDUCE,
    P_UNFOLD_SETUP,
    P_RUN,
    P_WAIT,
    P_UNFOLD_PICK,
    P_UNFOLD_LANE,
    P_REFINE_BASE,
    P_REFINE_SETUP,
    P_REFINE_PICK,
    P_CELL_READ,
    P_CELL_TAKE,
    P_CELL_SPLIT,
    P_CELL_DIFF,
    P_CELL_COMPARE,
    P_CELL_SHIFT,
    P_HANDOFF_DOPPLER,
    P_HANDOFF_CODE,
    P_HANDOFF_RATE,
    P_DONE
  } state_e;

  typedef enum logic [2:0] {
    R_STREAM,
    R_PHASE,
    R_LANE,
    R_REFINE,
    R_CELL,
    R_HANDOFF
  } reduce_e;

  state_e state_q;
  reduce_e reduce_target_q;
  logic [1:0] peak_q;
  logic [1:0] stream_q;
  logic [1:0] offset_index_q;
  logic more_peaks;
  logic [2:0] fold_count;

  logic mul_issued_q;

  logic signed [FREQ_W+2:0] triple_step_q;
  logic [FREQ_W-1:0] offset_word_q[NUM_OFFSETS];
  logic [FREQ_W-1:0] carrier_offset_q[NUM_OFFSETS];
  logic [FREQ_W-1:0] bin_doppler_q[NUM_PEAKS];
  logic [FREQ_W-1:0] bin_carrier_q[NUM_PEAKS];
  logic [RATE_W-1:0] bin_rate_q[NUM_PEAKS];
  logic [FREQ_W-1:0] code_doppler_q;
  logic [CHIP_W-1:0] lane_chip_q[NUM_PEAKS];
  logic [CODE_FRAC_W-1:0] lane_frac_q[NUM_PEAKS];
  logic [1:0] offset_pick_q[NUM_PEAKS];

  logic [WIDE_W-1:0] move_base;
  logic [WIDE_W-1:0] move_step;
  logic move_back;
  logic [CODE_FRAC_W+REDUCE_W-1:0] moved;

  logic signed [REDUCE_W-1:0] reduce_q;
  logic [CODE_FRAC_W-1:0] reduce_frac_q;
  logic [REDUCE_W-1:0] reduce_modulus_q;
  logic [2:0] reduce_extra_q;
  logic reduce_in_range;

  logic [1:0] unfold_chain;
  logic [LANE_W-1:0] unfold_offset;
  logic [1:0] unfold_chain_q;
  logic [LANE_W-1:0] unfold_offset_q;
  logic [LANE_W-1:0] unfold_mask;

  logic final_valid_q;
  logic [LANE_W-1:0] final_lane_q;
  logic [NONCOHERENT_W-1:0] final_sum_q;
  logic bank_done_q;

  logic [SEGMENT_W-1:0] segment_q;
  logic refine_bank_q;
  logic cell_enable;
  logic [1:0] cell_index_q;
  logic [NONCOHERENT_W-1:0] cell_q[3];
  logic [NONCOHERENT_W-1:0] cell_low_q;
  logic [NONCOHERENT_W-1:0] cell_high_q;
  logic cell_later_q;
  logic [NONCOHERENT_W-1:0] cell_x_q;
  logic signed [NONCOHERENT_W:0] cell_y_q;
  logic [1:0] cell_count_q;
  logic [7:0] cell_constant;
  logic [CODE_REFINE_W-1:0] code_refine_q[NUM_PEAKS];

  logic best_valid_q[RANGES];
  logic [NONCOHERENT_W-1:0] best_sum_q[RANGES];
  logic [LANE_W-1:0] best_lane_q[RANGES];

  assign fold_count = 3'(1 << job.fields.fold_log);
  assign more_peaks = peak_q != 2'd3 && peaks[peak_q+1'b1].valid;
  assign active = state_q != P_IDLE;
  assign done = state_q == P_DONE;
  assign run_pass = state_q == P_RUN;
  assign preload_count = refine ? PHASE_SAMPLES_W'(NUM_LANES / NUM_SEGMENTS) :
      PHASE_SAMPLES_W'(NUM_LANES >> job.fields.fold_log);
  assign split = refine ?
      '{chain_log: 3'd0, stream_log: 3'd2} :
      '{chain_log: 3'(4 - job.fields.fold_log), stream_log: 3'(4 - job.fields.fold_log)};

  assign mul_start = state_q inside {P_OFFSET_CARRIER, P_DOPPLER, P_CARRIER, P_CODE, P_RATE,
                                     P_UNFOLD_LANE, P_CELL_COMPARE, P_CELL_SHIFT, P_HANDOFF_CODE,
                                     P_HANDOFF_RATE} &&
      !mul_issued_q && mul_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mul_issued_q <= 1'b0;
    else if (mul_start) mul_issued_q <= 1'b1;
    else if (mul_done || abort) mul_issued_q <= 1'b0;
  end

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    case (state_q)
      P_OFFSET_CARRIER: begin
        mul_a = RATE_W'(signed'(offset_word_q[offset_index_q]));
        mul_b = 32'(job.decimation);
      end
      P_DOPPLER: begin
        mul_a = RATE_W'(signed'(job.fields.step_doppler));
        mul_b = 32'(peaks[peak_q].bin);
      end
      P_CARRIER: begin
        mul_a = RATE_W'(signed'(bin_doppler_q[peak_q]));
        mul_b = 32'(job.decimation);
      end
      P_CODE: begin
        mul_a = RATE_W'(signed'(bin_doppler_q[peak_q]));
        mul_b = job.fields.desc.carrier_ratio;
      end
      P_RATE: begin
        mul_a = RATE_W'(signed'(code_doppler_q));
        mul_b = 32'(job.decimation);
      end
      P_UNFOLD_LANE: begin
        mul_a = bin_rate_q[peak_q];
        mul_b = 32'(unfold_offset_q);
      end
      P_CELL_COMPARE: begin
        mul_a = RATE_W'(cell_y_q);
        mul_b = 32'(cell_constant);
      end
      P_CELL_SHIFT: begin
        mul_a = cell_later_q ? bin_rate_q[peak_q] : -bin_rate_q[peak_q];
        mul_b = 32'(cell_count_q);
      end
      P_HANDOFF_CODE: begin
        mul_a = RATE_W'(signed'(handoff_doppler));
        mul_b = job.fields.desc.carrier_ratio;
      end
      P_HANDOFF_RATE: begin
        mul_a = RATE_W'(signed'(job.fields.desc.chip_rate_word + code_doppler_q));
        mul_b = 32'(job.decimation - 1'b1);
      end
      default: ;
    endcase
  end

  // The finished sums come straight from the power unit's saturating add,
  // so they are registered before the compare. The bank end is delayed with
  // them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_q <= 1'b0;
      bank_done_q   <= 1'b0;
    end else begin
      final_valid_q <= final_valid && active && !abort;
      bank_done_q   <= bank_done && active && !abort;
    end
  end

  always_ff @(posedge clk) begin
    final_lane_q <= final_lane;
    final_sum_q  <= final_sum;
  end

  // Best lane of each range over a post-pass, the lowest lane among equal
  // sums. An unfolding pass is one range, a refinement pass one per peak.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int range = 0; range < RANGES; range++) best_valid_q[range] <= 1'b0;
    end else if (run_pass) begin
      for (int range = 0; range < RANGES; range++) best_valid_q[range] <= 1'b0;
    end else if (final_valid_q) begin
      logic [1:0] range;
      range = refine ? final_lane_q[LANE_W-1-:2] : 2'd0;
      if (!best_valid_q[range] || final_sum_q > best_sum_q[range]) begin
        best_valid_q[range] <= 1'b1;
        best_sum_q[range]   <= final_sum_q;
        best_lane_q[range]  <= final_lane_q;
      end
    end
  end

  // Chain and lane of the unfolding winner, and the lane offset e - E / 2,
  // which is e with its top bit inverted and sign-extended
  assign unfold_mask   = LANE_W'((NUM_LANES >> job.fields.fold_log) - 1);
  assign unfold_chain  = 2'(best_lane_q[0] >> (LANE_W - 32'(job.fields.fold_log)));
  assign unfold_offset = best_lane_q[0] & unfold_mask;

  function automatic logic signed [REDUCE_W-1:0] centred(logic [LANE_W-1:0] lane,
                                                         logic [LANE_W-1:0] mask);
    logic [LANE_W-1:0] half;
    logic [LANE_W-1:0] above;
    half  = (mask >> 1) + 1'b1;
    above = lane & ~half;
    return (lane & half) != '0 ? REDUCE_W'(above) : REDUCE_W'(lane) | ~REDUCE_W'(mask >> 1);
  endfunction

  // Phase moves of the lane phases, one shared add. Only bits below
  // CODE_FRAC_W + REDUCE_W reach the reduction, so the sign of the shift
  // does not matter.
  always_comb begin
    move_base = WIDE_W'({lane_chip_q[peak_q], lane_frac_q[peak_q]});
    move_step = WIDE_W'(mul_product);
    move_back = 1'b0;
    case (state_q)
      // Unfolding: chain m starts at the peak phase + m x len / L - E / 2 lanes
      P_STREAM_BASE: begin
        move_base = WIDE_W'({peaks[peak_q].chip, peaks[peak_q].frac});
        move_step = WIDE_W'(signed'(bin_rate_q[peak_q])) << (LANE_W - 1 - 32'(job.fields.fold_log));
        move_back = 1'b1;
      end
      // Refinement: stream i starts at the lane phase of peak i - E / 2 lanes
      P_REFINE_BASE: begin
        move_step = WIDE_W'(signed'(bin_rate_q[peak_q])) << (REFINE_LOG - 1);
        move_back = 1'b1;
      end
      // Unfolding winner: the chain start + e x R
      P_UNFOLD_LANE: begin
        move_base = WIDE_W'({stream_chip[unfold_chain_q], stream_frac[unfold_chain_q]});
      end
      P_CELL_SHIFT: move_step = WIDE_W'(mul_product >>> 3);
      P_HANDOFF_RATE: begin
        move_step = WIDE_W'(mul_product >>> 1);
        move_back = 1'b1;
      end
      default: ;
    endcase
    moved = (CODE_FRAC_W + REDUCE_W)'(move_back ? move_base - move_step : move_base + move_step);
  end

  // Reduction modulo len or len x s, one add a clock
  assign reduce_in_range = reduce_extra_q == '0 && reduce_q >= 0 &&
      reduce_q < signed'(reduce_modulus_q);

  // Handoff phase, reduced modulo len like the stream phases
  assign handoff_write = state_q == P_REDUCE && reduce_target_q == R_HANDOFF && reduce_in_range;
  assign handoff_chip = CHIP_W'(reduce_q);
  assign handoff_frac = reduce_frac_q;
  assign handoff_peak = peak_q;

  for (genvar peak = 0; peak < NUM_PEAKS; peak++) begin : g_offset
    assign offset[peak] = OFFSET_W'({offset_pick_q[peak], 1'b1}) - OFFSET_W'(4);
  end

  // Code refinement from the centre lane of the winning group and its two
  // neighbours, for BPSK at one or two samples a chip only
  assign cell_enable = job.fields.spc_log < 2'd2 && job.fields.desc.modulation == MOD_BPSK;
  assign cell_read = state_q == P_CELL_READ;
  assign cell_bank = refine_bank_q;
  assign cell_lane = {
    peak_q,
    offset_pick_q[peak_q],
    REFINE_LOG'((NUM_LANES / NUM_SEGMENTS / 2) - 1 + 32'(cell_index_q))
  };

  always_comb begin
    case ({
      job.fields.spc_log[0], cell_index_q
    })
      3'b000:  cell_constant = 8'd1;
      3'b001:  cell_constant = 8'd14;
      3'b010:  cell_constant = 8'd53;
      3'b100:  cell_constant = 8'd22;
      3'b101:  cell_constant = 8'd73;
      default: cell_constant = 8'd135;
    endcase
  end

  for (genvar peak = 0; peak < NUM_PEAKS; peak++) begin : g_code_refine
    assign code_refine[peak] = code_refine_q[peak];
  end

  always_ff @(posedge clk) begin
    if (bank_done && active) refine_bank_q <= bank_done_index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= P_IDLE;
      refine <= 1'b0;
      carrier_write <= 1'b0;
    end else if (abort) begin
      state_q <= P_IDLE;
      refine <= 1'b0;
      carrier_write <= 1'b0;
    end else begin
      carrier_write <= 1'b0;
      case (state_q)
        P_IDLE: begin
          refine <= 1'b0;
          if (start) state_q <= P_OFFSET_TRIPLE;
        end

        P_OFFSET_TRIPLE: begin
          triple_step_q <= (FREQ_W + 3)'(signed'(job.fields.step_doppler)) +
              ((FREQ_W + 3)'(signed'(job.fields.step_doppler)) <<< 1);
          state_q <= P_OFFSET_WORDS;
        end

        // (o x step) >>> 3 for o = -3, -1, 1, 3
        P_OFFSET_WORDS: begin
          logic signed [FREQ_W+2:0] step_wide;
          step_wide = (FREQ_W + 3)'(signed'(job.fields.step_doppler));
          offset_word_q[0] <= FREQ_W'((-triple_step_q) >>> 3);
          offset_word_q[1] <= FREQ_W'((-step_wide) >>> 3);
          offset_word_q[2] <= FREQ_W'(step_wide >>> 3);
          offset_word_q[3] <= FREQ_W'(triple_step_q >>> 3);
          offset_index_q <= '0;
          state_q <= P_OFFSET_CARRIER;
        end

        P_OFFSET_CARRIER: begin
          if (mul_done) begin
            carrier_offset_q[offset_index_q] <= FREQ_W'(mul_product);
            offset_index_q <= offset_index_q + 1'b1;
            if (offset_index_q == 2'd3) begin
              peak_q  <= '0;
              state_q <= peaks[0].valid ? P_DOPPLER : P_DONE;
            end
          end
        end

        // Bin words of each valid peak
        P_DOPPLER: begin
          if (mul_done) begin
            bin_doppler_q[peak_q] <= job.fields.first_doppler + FREQ_W'(mul_product);
            state_q <= P_CARRIER;
          end
        end

        P_CARRIER: begin
          if (mul_done) begin
            bin_carrier_q[peak_q] <= FREQ_W'(mul_product);
            state_q <= P_CODE;
          end
        end

        P_CODE: begin
          if (mul_done) begin
            code_doppler_q <= FREQ_W'(mul_product >>> 32);
            state_q <= P_RATE;
          end
        end

        P_RATE: begin
          if (mul_done) begin
            bin_rate_q[peak_q] <= RATE_W'((MUL_PRODUCT_W'(1) << (32 - 32'(job.fields.spc_log))) +
                                          mul_product);
            resolved_phase[peak_q] <= peaks[peak_q].phase;
            lane_chip_q[peak_q] <= peaks[peak_q].chip;
            lane_frac_q[peak_q] <= peaks[peak_q].frac;
            if (more_peaks) begin
              peak_q  <= peak_q + 1'b1;
              state_q <= P_DOPPLER;
            end else begin
              peak_q  <= '0;
              state_q <= (job.fields.fold_log != '0) ? P_STREAM_BASE : P_REFINE_BASE;
            end
          end
        end

        P_STREAM_BASE: begin
          reduce_q <= moved[CODE_FRAC_W+:REDUCE_W];
          reduce_frac_q <= moved[CODE_FRAC_W-1:0];
          reduce_modulus_q <= REDUCE_W'(job.fields.code_len);
          reduce_extra_q <= '0;
          reduce_target_q <= R_STREAM;
          stream_q <= '0;
          state_q <= P_REDUCE;
        end

        P_REDUCE: begin
          if (reduce_extra_q != '0) begin
            reduce_q <= reduce_q + signed'(REDUCE_W'(job.folded_phases));
            reduce_extra_q <= reduce_extra_q - 1'b1;
          end else if (reduce_q < 0) begin
            reduce_q <= reduce_q + signed'(reduce_modulus_q);
          end else if (!reduce_in_range) begin
            reduce_q <= reduce_q - signed'(reduce_modulus_q);
          end else begin
            case (reduce_target_q)
              R_STREAM: begin
                stream_chip[stream_q] <= CHIP_W'(reduce_q);
                stream_frac[stream_q] <= reduce_frac_q;
                stream_rate[stream_q] <= bin_rate_q[peak_q];
                if (3'(stream_q) + 1'b1 == fold_count) begin
                  state_q <= P_UNFOLD_SETUP;
                end else begin
                  stream_q <= stream_q + 1'b1;
                  reduce_q <= reduce_q + signed'(REDUCE_W'(job.fields.code_len >>
                                                           job.fields.fold_log));
                end
              end
              R_PHASE: begin
                resolved_phase[peak_q] <= PHASE_SAMPLES_W'(reduce_q);
                state_q <= P_UNFOLD_LANE;
              end
              R_LANE: begin
                lane_chip_q[peak_q] <= CHIP_W'(reduce_q);
                lane_frac_q[peak_q] <= reduce_frac_q;
                if (more_peaks) begin
                  peak_q  <= peak_q + 1'b1;
                  state_q <= P_STREAM_BASE;
                end else begin
                  peak_q  <= '0;
                  state_q <= P_REFINE_BASE;
                end
              end
              R_CELL: begin
                lane_chip_q[peak_q] <= CHIP_W'(reduce_q);
                lane_frac_q[peak_q] <= reduce_frac_q;
                if (more_peaks) begin
                  peak_q  <= peak_q + 1'b1;
                  state_q <= P_CELL_READ;
                end else begin
                  peak_q  <= '0;
                  state_q <= P_HANDOFF_DOPPLER;
                end
              end
              R_HANDOFF: begin
                if (more_peaks) begin
                  peak_q  <= peak_q + 1'b1;
                  state_q <= P_HANDOFF_DOPPLER;
                end else begin
                  state_q <= P_DONE;
                end
              end
              default: begin
                stream_chip[peak_q] <= CHIP_W'(reduce_q);
                stream_frac[peak_q] <= reduce_frac_q;
                stream_rate[peak_q] <= bin_rate_q[peak_q];
                if (more_peaks) begin
                  peak_q  <= peak_q + 1'b1;
                  state_q <= P_REFINE_BASE;
                end else begin
                  segment_q <= '0;
                  state_q   <= P_REFINE_SETUP;
                end
              end
            endcase
          end
        end

        P_UNFOLD_SETUP: begin
          carrier_write <= 1'b1;
          carrier_all   <= 1'b1;
          carrier_word  <= bin_carrier_q[peak_q];
          state_q       <= P_RUN;
        end

        P_RUN: state_q <= P_WAIT;

        P_WAIT: begin
          if (bank_done_q) state_q <= refine ? P_REFINE_PICK : P_UNFOLD_PICK;
        end

        // Resolved phase of the winner: lane index + m x Pf + e - E / 2
        P_UNFOLD_PICK: begin
          unfold_chain_q <= unfold_chain;
          unfold_offset_q <= unfold_offset;
          reduce_q <= signed'(REDUCE_W'(peaks[peak_q].phase)) + centred(unfold_offset, unfold_mask);
          reduce_extra_q <= {1'b0, unfold_chain} + {2'b0, peaks[peak_q].wrapped};
          reduce_modulus_q <= REDUCE_W'(job.fields.code_len) << job.fields.spc_log;
          reduce_target_q <= R_PHASE;
          state_q <= P_REDUCE;
        end

        // Its lane phase: the chain start + e x R
        P_UNFOLD_LANE: begin
          if (mul_done) begin
            reduce_q <= moved[CODE_FRAC_W+:REDUCE_W];
            reduce_frac_q <= moved[CODE_FRAC_W-1:0];
            reduce_modulus_q <= REDUCE_W'(job.fields.code_len);
            reduce_extra_q <= '0;
            reduce_target_q <= R_LANE;
            state_q <= P_REDUCE;
          end
        end

        P_REFINE_BASE: begin
          reduce_q <= moved[CODE_FRAC_W+:REDUCE_W];
          reduce_frac_q <= moved[CODE_FRAC_W-1:0];
          reduce_modulus_q <= REDUCE_W'(job.fields.code_len);
          reduce_extra_q <= '0;
          reduce_target_q <= R_REFINE;
          state_q <= P_REDUCE;
        end

        // Segment 4i + q runs peak i at offset q, one segment a clock. A
        // missing peak repeats peak 0.
        P_REFINE_SETUP: begin
          logic [1:0] peak;
          peak = peaks[segment_q[SEGMENT_W-1-:2]].valid ? segment_q[SEGMENT_W-1-:2] : 2'd0;
          carrier_write <= 1'b1;
          carrier_all <= 1'b0;
          carrier_segment <= segment_q;
          carrier_word <= bin_carrier_q[peak] + carrier_offset_q[segment_q[1:0]];
          segment_q <= segment_q + 1'b1;
          if (segment_q == SEGMENT_W'(NUM_SEGMENTS - 1)) begin
            for (int stream = 1; stream < NUM_STREAMS; stream++) begin
              if (!peaks[stream].valid) begin
                stream_chip[stream] <= stream_chip[0];
                stream_frac[stream] <= stream_frac[0];
                stream_rate[stream] <= stream_rate[0];
              end
            end
            refine  <= 1'b1;
            state_q <= P_RUN;
          end
        end

        P_REFINE_PICK: begin
          for (int peak = 0; peak < NUM_PEAKS; peak++) begin
            offset_pick_q[peak] <= 2'(best_lane_q[peak] >> REFINE_LOG);
            code_refine_q[peak] <= '0;
          end
          peak_q <= '0;
          cell_index_q <= '0;
          state_q <= cell_enable ? P_CELL_READ : P_HANDOFF_DOPPLER;
        end

        // Cells l, c and r of the winning group, one read a clock
        P_CELL_READ: state_q <= P_CELL_TAKE;

        P_CELL_TAKE: begin
          cell_q[cell_index_q] <= cell_data;
          if (cell_index_q == 2'd2) begin
            cell_index_q <= '0;
            state_q <= P_CELL_SPLIT;
          end else begin
            cell_index_q <= cell_index_q + 1'b1;
            state_q <= P_CELL_READ;
          end
        end

        P_CELL_SPLIT: begin
          cell_later_q <= cell_q[2] > cell_q[0];
          cell_low_q   <= (cell_q[2] > cell_q[0]) ? cell_q[0] : cell_q[2];
          cell_high_q  <= (cell_q[2] > cell_q[0]) ? cell_q[2] : cell_q[0];
          state_q      <= P_CELL_DIFF;
        end

        // y goes negative when the centre is below both neighbours, and then
        // every compare holds
        P_CELL_DIFF: begin
          cell_x_q <= cell_high_q - cell_low_q;
          cell_y_q <= signed'({1'b0, cell_q[1]}) - signed'({1'b0, cell_low_q});
          cell_count_q <= '0;
          state_q <= P_CELL_COMPARE;
        end

        // 256 x against K y for the three constants of the spc
        P_CELL_COMPARE: begin
          if (mul_done) begin
            if (MUL_PRODUCT_W'(signed'({2'b0, cell_x_q, 8'b0})) > mul_product)
              cell_count_q <= cell_count_q + 1'b1;
            if (cell_index_q == 2'd2) begin
              cell_index_q <= '0;
              state_q <= P_CELL_SHIFT;
            end else begin
              cell_index_q <= cell_index_q + 1'b1;
            end
          end
        end

        // Lane phase moved by rho eighths of a lane, rho = +-count
        P_CELL_SHIFT: begin
          if (mul_done) begin
            code_refine_q[peak_q] <= cell_later_q ? CODE_REFINE_W'(cell_count_q) :
                -CODE_REFINE_W'(cell_count_q);
            reduce_q <= moved[CODE_FRAC_W+:REDUCE_W];
            reduce_frac_q <= moved[CODE_FRAC_W-1:0];
            reduce_modulus_q <= REDUCE_W'(job.fields.code_len);
            reduce_extra_q <= '0;
            reduce_target_q <= R_CELL;
            state_q <= P_REDUCE;
          end
        end

        // Handoff of each valid peak at the refined Doppler
        P_HANDOFF_DOPPLER: begin
          handoff_doppler <= bin_doppler_q[peak_q] + offset_word_q[offset_pick_q[peak_q]];
          state_q <= P_HANDOFF_CODE;
        end

        P_HANDOFF_CODE: begin
          if (mul_done) begin
            code_doppler_q <= FREQ_W'(mul_product >>> 32);
            state_q <= P_HANDOFF_RATE;
          end
        end

        // Moved from the centre of the first snapshot sample to S0
        P_HANDOFF_RATE: begin
          if (mul_done) begin
            reduce_q <= moved[CODE_FRAC_W+:REDUCE_W];
            reduce_frac_q <= moved[CODE_FRAC_W-1:0];
            reduce_modulus_q <= REDUCE_W'(job.fields.code_len);
            reduce_extra_q <= '0;
            reduce_target_q <= R_HANDOFF;
            state_q <= P_REDUCE;
          end
        end

        P_DONE: state_q <= P_IDLE;

        default: state_q <= P_IDLE;
      endcase
    end
  end

endmodule
