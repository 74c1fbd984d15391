// Search sequencer
//
// Takes one ACQ at a time from the queue, runs or reuses its capture, then
// sets up each Doppler bin with the serial multiplier while the previous bin's
// passes replay the snapshot. A pass opens only on a completely preloaded
// replica, so passes run back to back unless the preload is late, and then
// the replay waits for it. After the last pass drains through the power unit
// and the peak scanner, it sorts the peaks, runs the post-passes that the
// post-pass unit asks for, and issues the record.
module ppy_search_sequencer
  import ppy_pkg::*;
  import ppy_search_pkg::*;
#(
    parameter  int NUM_LANES = 512,
    parameter  int TAG_W     = 3,
    localparam int LANE_W    = $clog2(NUM_LANES)
) (
    input logic clk,
    input logic rst_n,

    // Commands
    input  logic        abort_now,
    input  logic        job_start,
    input  acq_job_t    job_head,
    output acq_job_t    job,
    output logic        idle,
    output logic        sequencer_ack,
    output ack_status_e sequencer_ack_status,
    input  logic        sequencer_ack_wait,

    // Capture
    output logic capture_start,
    output logic capture_abort,
    input  logic capture_done,
    input  logic capture_aborted,
    input  logic gap,

    // Snapshot
    input  logic                      snapshot_valid,
    input  logic [  DECIMATION_W-1:0] snapshot_decimation,
    input  logic [SNAP_SAMPLES_W-1:0] snapshot_samples,
    output logic                      capturing,
    output logic                      snapshot_invalidate,
    output logic                      snapshot_commit,
    output logic                      read,
    output logic [SNAP_SAMPLES_W-1:0] read_sample,

    // Replay stage, aligned with the levels from the snapshot
    output logic              replay_valid,
    output logic              replay_pass_first,
    output logic              replay_interval_first,
    output logic              replay_interval_last,
    output logic [ TAG_W-1:0] replay_tag,
    output logic [FREQ_W-1:0] replay_carrier,
    output logic [FREQ_W-1:0] sideband_carrier,

    // Replica
    output logic                       preload_fresh,
    output logic                       preload_copy,
    output logic [         RATE_W-1:0] preload_rate,
    output logic [PHASE_SAMPLES_W-1:0] preload_count,
    output logic                       replica_swap,
    input  logic                       preload_done,

    // Lanes, power and peaks
    output logic                       kill,
    output logic                       lanes_enable,
    input  logic                       unload_valid,
    input  logic                       bank_done,
    input  logic                       bank_done_index,
    input  logic                       scan_busy,
    output logic [          BIN_W-1:0] scan_bin,
    output logic                       scan_new_bin,
    output logic [           LANE_W:0] scan_cells,
    output logic [         RATE_W-1:0] scan_rate,
    output logic                       peaks_clear,
    output logic                       peaks_sort,
    output logic [PHASE_SAMPLES_W-1:0] first_phase,

    // Record and handoff
    output logic                     record_issue,
    input  logic                     record_busy,
    output logic                     truncated,
    output logic                     gap_flag,
    output logic [ PASS_COUNT_W-1:0] pass_count,
    output logic [CYCLE_COUNT_W-1:0] cycle_count,

    // Shared serial multiplier
    output logic                            mul_start,
    output logic signed [       RATE_W-1:0] mul_a,
    output logic        [             31:0] mul_b,
    input  logic                            mul_idle,
    input  logic                            mul_done,
    input  logic signed [MUL_PRODUCT_W-1:0] mul_product,

    // Post-passes
    output logic post_start,
    input  logic post_run,
    input  logic post_done
);


  typedef enum logic [4:0] {
    S_IDLE,
    S_START,
    S_FIRST_PHASE,
    S_CAPTURE_REQUEST,
    S_CAPTURE,
    S_SIDEBAND,
    S_SETUP_CARRIER,
    S_SETUP_DOPPLER,
    S_SETUP_RATE,
    S_PRELOAD,
    S_PASSES,
    S_DRAIN,
    S_SORT,
    S_POST,
    S_RECORD
  } state_e;

  typedef struct packed {
    logic [BIN_W-1:0]  bin;
    logic              new_bin;
    logic [LANE_W:0]   cells;
    logic [RATE_W-1:0] rate;
  } pass_info_t;

  state_e state_q;
  acq_job_t job_q;
  logic gap_kill;
  logic truncated_q;
  logic gap_flag_q;
  logic job_aborted_q;
  logic starting;

  logic mul_issued_q;

  logic [BIN_W-1:0] setup_bin_q;
  logic [FREQ_W-1:0] setup_doppler_q;
  logic [FREQ_W-1:0] setup_carrier_q;
  logic [FREQ_W-1:0] setup_code_doppler_q;
  logic [RATE_W-1:0] setup_rate_q;
  logic setup_ready_q;
  logic [FREQ_W-1:0] sideband_carrier_q;

  logic [FREQ_W-1:0] pass_carrier_q;
  logic [RATE_W-1:0] pass_rate_q;
  logic [BIN_W-1:0] pass_bin_q;
  logic [PHASE_SAMPLES_W:0] remaining_q;
  logic pass_new_bin_q;
  logic [LANE_W:0] pass_cells_q;
  logic pass_bank_q;
  logic pass_last_q;
  logic pass_running_q;
  pass_info_t pass_info_q[2];

  logic [SNAP_SAMPLES_W-1:0] sample_q;
  logic [COHERENT_SAMPLES_W-1:0] interval_sample_q;
  logic [7:0] interval_q;
  logic pass_start;
  logic sample_last_of_pass;
  logic next_is_new_bin;
  logic more_groups;
  logic [LANE_W:0] lanes_per_pass;
  logic [PHASE_SAMPLES_W-1:0] first_phase_q;
  logic start_first_pass;
  logic pass_end;
  logic resume;
  logic pass_waiting_q;
  logic opening;
  logic opening_new_bin;
  logic preload_pending_q;

  logic replay_valid_q;
  logic lanes_busy;
  logic bank_pending_q;

  logic [PASS_COUNT_W-1:0] pass_count_q;
  logic [CYCLE_COUNT_W-1:0] cycle_count_q;
  logic counting_q;

  logic post_pass_q;

  assign job = job_q;
  assign idle = state_q == S_IDLE;
  assign starting = state_q inside {S_START, S_CAPTURE_REQUEST, S_CAPTURE};

  assign gap_kill = gap && state_q inside {S_FIRST_PHASE, S_SIDEBAND,
      S_SETUP_CARRIER, S_SETUP_DOPPLER, S_SETUP_RATE, S_PRELOAD, S_PASSES, S_DRAIN, S_SORT,
      S_POST};
  assign kill = (abort_now && !(state_q inside {S_IDLE, S_RECORD})) || gap_kill;

  // Capture and snapshot
  // Start and abort reach the ingress from registers, one clock after the
  // state decides them. The ingress sees the start before any abort of the
  // same capture, because an abort needs S_CAPTURE.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_start <= 1'b0;
      capture_abort <= 1'b0;
    end else begin
      capture_start <= state_q == S_CAPTURE_REQUEST && !abort_now && !job_aborted_q;
      capture_abort <= abort_now && state_q == S_CAPTURE;
    end
  end
  assign capturing = state_q == S_CAPTURE;
  assign snapshot_invalidate = gap || (state_q == S_START && !job_q.fields.reuse) ||
      (kill && state_q == S_CAPTURE);
  assign snapshot_commit = state_q == S_CAPTURE && sequencer_ack && !sequencer_ack_wait &&
      sequencer_ack_status == ACK_OK;
  assign read = pass_running_q;
  assign read_sample = sample_q;

  always_ff @(posedge clk) begin
    if (job_start) job_q <= job_head;
  end

  // Acknowledgment of the running ACQ
  always_comb begin
    sequencer_ack = 1'b0;
    sequencer_ack_status = ACK_OK;
    case (state_q)
      S_START: begin
        if (job_q.fields.reuse) begin
          sequencer_ack = 1'b1;
          sequencer_ack_status = (snapshot_valid && snapshot_decimation == job_q.decimation &&
              snapshot_samples == job_q.snap_samples) ? ACK_OK : ACK_BAD_STATE;
        end
      end
      S_CAPTURE: begin
        if (capture_done) sequencer_ack = 1'b1;
        if (capture_aborted) begin
          sequencer_ack = 1'b1;
          sequencer_ack_status = ACK_CAPTURE_ERROR;
        end
        if (abort_now) begin
          sequencer_ack = 1'b1;
          sequencer_ack_status = ACK_ABORTED;
        end
      end
      S_CAPTURE_REQUEST: begin
        if (abort_now) begin
          sequencer_ack = 1'b1;
          sequencer_ack_status = ACK_ABORTED;
        end
      end
      default: ;
    endcase
    if (starting && (job_aborted_q || abort_now)) begin
      sequencer_ack = 1'b1;
      sequencer_ack_status = ACK_ABORTED;
    end
  end

  // An ABORT that meets a starting ACQ whose acknowledgment must wait
  // behind other acknowledgments is remembered until that one goes out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_aborted_q <= 1'b0;
    else if (state_q == S_IDLE) job_aborted_q <= 1'b0;
    else if (starting && abort_now) job_aborted_q <= 1'b1;
  end

  // One product per visit of a multiplying state. The state moves on in the
  // clock after done, so the issued flag must hold until then.

  assign mul_start = state_q inside {S_SIDEBAND, S_SETUP_CARRIER, S_SETUP_DOPPLER, S_SETUP_RATE} &&
      !mul_issued_q && mul_idle && !setup_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mul_issued_q <= 1'b0;
    else if (mul_start) mul_issued_q <= 1'b1;
    else if (mul_done || kill) mul_issued_q <= 1'b0;
  end

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    case (state_q)
      S_SIDEBAND: begin
        mul_a = RATE_W'(signed'(job_q.fields.desc.subcarrier_word));
        mul_b = 32'(job_q.decimation);
      end
      S_SETUP_CARRIER: begin
        mul_a = RATE_W'(signed'(setup_doppler_q));
        mul_b = 32'(job_q.decimation);
      end
      S_SETUP_DOPPLER: begin
        mul_a = RATE_W'(signed'(setup_doppler_q));
        mul_b = job_q.fields.desc.carrier_ratio;
      end
      S_SETUP_RATE: begin
        mul_a = RATE_W'(signed'(setup_code_doppler_q));
        mul_b = 32'(job_q.decimation);
      end
      default: ;
    endcase
  end

  // Sample stream and cycle count
  assign lanes_per_pass = job_q.fields.sideband ? (LANE_W + 1)'(NUM_LANES / 2) :
      (LANE_W + 1)'(NUM_LANES);
  assign more_groups = remaining_q > (PHASE_SAMPLES_W + 1)'(lanes_per_pass);
  assign next_is_new_bin = !more_groups;
  assign sample_last_of_pass = sample_q == job_q.snap_samples - 1'b1;
  assign pass_start = pass_running_q && sample_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q <= '0;
      interval_sample_q <= '0;
      interval_q <= '0;
      cycle_count_q <= '0;
      bank_pending_q <= 1'b0;
    end else begin
      if (counting_q) cycle_count_q <= cycle_count_q + 1'b1;

      if (state_q == S_FIRST_PHASE) begin
        sample_q <= '0;
        interval_sample_q <= '0;
        interval_q <= '0;
        cycle_count_q <= '0;
      end

      if (pass_running_q) begin
        if (sample_last_of_pass) sample_q <= '0;
        else sample_q <= sample_q + 1'b1;
        if (interval_sample_q == job_q.coherent_samples - 1'b1) begin
          interval_sample_q <= '0;
          interval_q <= (interval_q == job_q.fields.nnc - 1'b1) ? '0 : interval_q + 1'b1;
        end else begin
          interval_sample_q <= interval_sample_q + 1'b1;
        end
      end

      if (bank_done) bank_pending_q <= 1'b0;
      if (pass_running_q && sample_last_of_pass) bank_pending_q <= 1'b1;
      if (kill) bank_pending_q <= 1'b0;
    end
  end

  // Bin setup
  always_ff @(posedge clk) begin
    if (state_q == S_FIRST_PHASE) begin
      setup_bin_q <= '0;
      setup_doppler_q <= job_q.fields.first_doppler;
    end else if (state_q == S_SETUP_RATE && mul_done) begin
      setup_bin_q <= setup_bin_q + 1'b1;
      setup_doppler_q <= setup_doppler_q + job_q.fields.step_doppler;
    end
  end

  // Pass bookkeeping at the first sample of every pass. A pass that ends
  // before the replica of the next one is preloaded stops the replay, and the
  // next pass opens when the preload is done.
  assign start_first_pass = state_q == S_PRELOAD && preload_done && !setup_ready_q;
  assign pass_end = pass_running_q && sample_last_of_pass && !pass_last_q;
  assign resume = pass_waiting_q && preload_done;
  assign opening = start_first_pass || (pass_end && preload_done) || resume;
  assign opening_new_bin = start_first_pass || next_is_new_bin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_bank_q  <= 1'b0;
      pass_last_q  <= 1'b0;
      pass_count_q <= '0;
    end else if (state_q == S_FIRST_PHASE) begin
      pass_bank_q  <= 1'b1;
      pass_last_q  <= 1'b0;
      pass_count_q <= '0;
      remaining_q  <= '0;
      pass_bin_q   <= '0;
    end else if (opening) begin
      logic [PHASE_SAMPLES_W:0] phases_left;
      phases_left = opening_new_bin ? (PHASE_SAMPLES_W + 1)'(job_q.searched_phases) :
          remaining_q - (PHASE_SAMPLES_W + 1)'(lanes_per_pass);
      remaining_q <= phases_left;
      pass_cells_q <= (phases_left > (PHASE_SAMPLES_W + 1)'(lanes_per_pass)) ? lanes_per_pass :
          (LANE_W + 1)'(phases_left);
      pass_new_bin_q <= opening_new_bin;
      if (opening_new_bin) begin
        pass_carrier_q <= setup_carrier_q;
        pass_rate_q <= setup_rate_q;
        pass_bin_q <= setup_bin_q - 1'b1;
      end
      pass_last_q <= post_pass_q || ((phases_left <= (PHASE_SAMPLES_W + 1)'(lanes_per_pass)) &&
          ((opening_new_bin ? setup_bin_q : pass_bin_q + 1'b1) == job_q.fields.bin_count));
      pass_bank_q <= !pass_bank_q;
      pass_count_q <= pass_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      pass_info_q[pass_bank_q] <= '{
          bin: pass_bin_q,
          new_bin: pass_new_bin_q,
          cells: pass_cells_q,
          rate: pass_rate_q
      };
    end
  end

  assign scan_bin = pass_info_q[bank_done_index].bin;
  assign scan_new_bin = pass_info_q[bank_done_index].new_bin;
  assign scan_cells = pass_info_q[bank_done_index].cells;
  assign scan_rate = pass_info_q[bank_done_index].rate;

  // Preloads: a fresh start for a new bin once its setup is ready, or a
  // copy of the running unit one clock after a pass opens the next group.
  assign preload_fresh = setup_ready_q && !preload_pending_q && (state_q == S_PRELOAD ||
      (state_q == S_PASSES && ((pass_running_q && sample_q != '0) || pass_waiting_q)));
  assign preload_copy = pass_running_q && sample_q == SNAP_SAMPLES_W'(1) && more_groups &&
      !pass_last_q;
  assign preload_rate = setup_rate_q;
  assign preload_count = PHASE_SAMPLES_W'(lanes_per_pass);

  // The running unit changes after the last sample of a pass has taken its
  // replica value, one clock after the pass boundary is read from the RAM.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) replica_swap <= 1'b0;
    else replica_swap <= opening && !kill;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) preload_pending_q <= 1'b0;
    else if (kill || state_q == S_IDLE) preload_pending_q <= 1'b0;
    else if (preload_fresh || preload_copy) preload_pending_q <= 1'b1;
    else if (opening) preload_pending_q <= 1'b0;
  end

  // Replay stage behind the RAM read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid_q <= 1'b0;
      replay_pass_first <= 1'b0;
    end else begin
      replay_valid_q <= pass_running_q && !kill;
      replay_pass_first <= pass_start && !kill;
    end
  end

  always_ff @(posedge clk) begin
    replay_interval_first <= interval_sample_q == '0;
    replay_interval_last <= interval_sample_q == job_q.coherent_samples - 1'b1;
    replay_tag <= TAG_W'({pass_bank_q, interval_q == '0, interval_q == job_q.fields.nnc - 1'b1});
    replay_carrier <= pass_carrier_q;
  end

  assign replay_valid = replay_valid_q;
  assign sideband_carrier = sideband_carrier_q;
  assign lanes_enable = state_q != S_IDLE;
  assign lanes_busy = replay_valid_q || unload_valid;
  assign peaks_clear = state_q == S_FIRST_PHASE;
  assign peaks_sort = state_q == S_SORT;

  // Window start modulo the folded phases, at most three subtractions
  always_ff @(posedge clk) begin
    if (state_q == S_START) first_phase_q <= job_q.first_phase;
    else if (state_q == S_FIRST_PHASE && first_phase_q >= job_q.folded_phases)
      first_phase_q <= first_phase_q - job_q.folded_phases;
  end

  assign first_phase = first_phase_q;

  assign post_start = state_q == S_SORT;

  assign record_issue = state_q == S_RECORD && !record_busy;
  assign truncated = truncated_q;
  assign gap_flag = gap_flag_q;
  assign pass_count = pass_count_q;
  assign cycle_count = cycle_count_q;

  // Setup results are latched by the setup states; setup_ready marks a
  // finished bin setup waiting for its preload.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      truncated_q <= 1'b0;
      gap_flag_q <= 1'b0;
      setup_ready_q <= 1'b0;
      pass_running_q <= 1'b0;
      pass_waiting_q <= 1'b0;
      counting_q <= 1'b0;
      post_pass_q <= 1'b0;
    end else begin
      case (state_q)
        S_IDLE: begin
          truncated_q <= 1'b0;
          gap_flag_q  <= 1'b0;
          post_pass_q <= 1'b0;
          if (job_start) state_q <= S_START;
        end

        S_START: begin
          if (job_q.fields.reuse) begin
            if (!sequencer_ack_wait) begin
              state_q <= (sequencer_ack_status == ACK_OK) ? S_FIRST_PHASE : S_IDLE;
            end
          end else begin
            state_q <= S_CAPTURE_REQUEST;
          end
        end

        S_CAPTURE_REQUEST: begin
          if (abort_now) begin
            if (!sequencer_ack_wait) state_q <= S_IDLE;
          end else begin
            state_q <= S_CAPTURE;
          end
        end

        S_CAPTURE: begin
          if (sequencer_ack && !sequencer_ack_wait) begin
            state_q <= (sequencer_ack_status == ACK_OK) ? S_FIRST_PHASE : S_IDLE;
          end
        end

        S_FIRST_PHASE: begin
          if (first_phase_q < job_q.folded_phases) state_q <= S_SIDEBAND;
        end

        S_SIDEBAND: begin
          if (mul_done) begin
            sideband_carrier_q <= FREQ_W'(mul_product);
            state_q <= S_SETUP_CARRIER;
          end
        end

        S_SETUP_CARRIER: begin
          if (mul_done) begin
            setup_carrier_q <= FREQ_W'(mul_product);
            state_q <= S_SETUP_DOPPLER;
          end
        end

        S_SETUP_DOPPLER: begin
          if (mul_done) begin
            setup_code_doppler_q <= FREQ_W'(mul_product >>> 32);
            state_q <= S_SETUP_RATE;
          end
        end

        S_SETUP_RATE: begin
          if (mul_done) begin
            setup_rate_q <= RATE_W'((MUL_PRODUCT_W'(1) << (32 - 32'(job_q.fields.spc_log))) +
                                    mul_product);
            setup_ready_q <= 1'b1;
            state_q <= (pass_running_q || pass_waiting_q) ? S_PASSES : S_PRELOAD;
          end
        end

        S_PRELOAD: begin
          // Prologue of the first pass
          if (setup_ready_q) setup_ready_q <= 1'b0;
          if (preload_done && !setup_ready_q) begin
            pass_running_q <= 1'b1;
            counting_q <= 1'b1;
            state_q <= S_PASSES;
          end
        end

        S_PASSES: begin
          if (setup_ready_q && preload_fresh) setup_ready_q <= 1'b0;
          if (pass_running_q && sample_last_of_pass && pass_last_q) begin
            pass_running_q <= 1'b0;
            state_q <= post_pass_q ? S_POST : S_DRAIN;
          end else if (pass_start && next_is_new_bin && !pass_last_q) begin
            state_q <= S_SETUP_CARRIER;
          end
        end

        S_DRAIN: begin
          if (!lanes_busy && !scan_busy && !bank_pending_q) state_q <= S_SORT;
        end

        S_SORT: state_q <= S_POST;

        // Each post-pass runs alone, from a fresh preload to its last sample
        S_POST: begin
          if (post_run) begin
            post_pass_q <= 1'b1;
            setup_ready_q <= 1'b1;
            state_q <= S_PRELOAD;
          end
          if (post_done) state_q <= S_RECORD;
        end

        S_RECORD: begin
          if (!record_busy) begin
            counting_q <= 1'b0;
            state_q <= S_IDLE;
          end
        end

        default: state_q <= S_IDLE;
      endcase

      // Replay stop and restart around a late preload
      if (pass_end && !preload_done) begin
        pass_running_q <= 1'b0;
        pass_waiting_q <= 1'b1;
      end
      if (resume) begin
        pass_running_q <= 1'b1;
        pass_waiting_q <= 1'b0;
      end

      // ABORT and gap end the running search at once
      if (starting && job_aborted_q && !sequencer_ack_wait) state_q <= S_IDLE;
      if (kill) begin
        pass_running_q <= 1'b0;
        pass_waiting_q <= 1'b0;
        setup_ready_q  <= 1'b0;
        if (starting) begin
          state_q <= sequencer_ack_wait ? state_q : S_IDLE;
        end else begin
          truncated_q <= 1'b1;
          gap_flag_q <= gap_kill;
          state_q <= S_RECORD;
        end
      end
    end
  end

endmodule
