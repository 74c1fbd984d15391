// Decimating snapshot writer for the search
//
// After a capture request the writer waits for the next block start (S0),
// then wipes the IF with its own carrier NCO, sums D wiped samples, codes
// each sum to 2-bit I and Q against the threshold and packs 16 codes a word.
// A four-stage pipeline takes one input sample a clock. A front-end reset or
// a gap after S0 aborts the capture, and an abort from the search just stops it.
module ppy_snapshot_writer
  import ppy_pkg::*;
  import ppy_ingress_pkg::*;
(
    input  logic                      core_clk,
    input  logic                      core_rst_n,
    input  logic                      tap_valid,
    input  sample_tap_t               tap,
    input  logic                      tap_fe_reset,
    input  logic                      search_ingress_capture_start,
    input  capture_cfg_t              search_ingress_capture_cfg,
    input  logic                      search_ingress_capture_abort,
    output logic                      ingress_search_capture_started,
    output sample_time_t              ingress_search_capture_s0,
    output logic                      ingress_search_snap_valid,
    output logic         [WORD_W-1:0] ingress_search_snap_data,
    output logic                      ingress_search_capture_done,
    output logic                      ingress_search_capture_aborted
);

  localparam int SLOT_W = $clog2(SNAP_WORD_SAMPLES);

  typedef enum logic [1:0] {
    IDLE,
    ARMED,
    RUN,
    DRAIN
  } capture_state_e;

  typedef struct packed {
    logic                             first;
    logic                             last;
    logic                             final_sample;
    logic signed [SAMPLE_LEVEL_W-1:0] i_level;
    logic signed [SAMPLE_LEVEL_W-1:0] q_level;
    logic signed [TRIG_W-1:0]         cos_value;
    logic signed [TRIG_W-1:0]         sin_value;
  } wipe_stage_t;

  typedef struct packed {
    logic                      first;
    logic                      last;
    logic                      final_sample;
    logic signed [WIPED_W-1:0] wiped_i;
    logic signed [WIPED_W-1:0] wiped_q;
  } sum_stage_t;

  capture_state_e                      state;
  logic                                abort_request;
  logic                                capture_fault;
  logic                                begin_capture;
  logic                                take;
  logic                                group_last;
  logic                                final_sample;
  logic                                kill;
  logic                                pipeline_busy;

  logic           [  DECIMATION_W-1:0] decimation_count;
  logic           [SNAP_SAMPLES_W-1:0] snap_count;
  logic           [        FREQ_W-1:0] phase;
  logic           [               4:0] table_index;

  assign abort_request = search_ingress_capture_abort;
  assign begin_capture = state == ARMED && tap_valid && tap.block_start && !abort_request;
  assign capture_fault = state == RUN && (tap_fe_reset || (tap_valid && tap.gap));

  assign take = (begin_capture && search_ingress_capture_cfg.samples != '0)
             || (state == RUN && tap_valid && !abort_request && !capture_fault);

  // A decimation of 0 wraps the compare value to 63, so it sums 64 samples
  assign group_last = decimation_count == search_ingress_capture_cfg.decimation - 1'b1;
  assign final_sample = group_last && (snap_count == search_ingress_capture_cfg.samples - 1'b1);
  assign kill = abort_request || capture_fault;

  // Capture control
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state <= IDLE;
    end else begin
      case (state)
        IDLE: begin
          if (search_ingress_capture_start && !abort_request) state <= ARMED;
        end
        ARMED: begin
          if (abort_request) state <= IDLE;
          else if (begin_capture) begin
            state <= (take && !final_sample) ? RUN : DRAIN;
          end
        end
        RUN: begin
          if (kill) state <= IDLE;
          else if (take && final_sample) state <= DRAIN;
        end
        default: begin
          if (abort_request || !pipeline_busy) state <= IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ingress_search_capture_started <= 1'b0;
      ingress_search_capture_aborted <= 1'b0;
      ingress_search_capture_done    <= 1'b0;
    end else begin
      ingress_search_capture_started <= begin_capture;
      ingress_search_capture_aborted <= capture_fault && !abort_request;
      ingress_search_capture_done    <= state == DRAIN && !abort_request && !pipeline_busy;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ingress_search_capture_s0 <= '0;
    end else if (begin_capture) begin
      ingress_search_capture_s0 <= tap.time_stamp;
    end
  end

  // Decimation and NCO
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      decimation_count <= '0;
      snap_count       <= '0;
      phase            <= '0;
    end else if (state == IDLE) begin
      decimation_count <= '0;
      snap_count       <= '0;
      phase            <= '0;
    end else if (take) begin
      phase <= phase + search_ingress_capture_cfg.if_word;
      if (group_last) begin
        decimation_count <= '0;
        snap_count       <= snap_count + 1'b1;
      end else begin
        decimation_count <= decimation_count + 1'b1;
      end
    end
  end

  assign table_index = phase[FREQ_W-1-:5];

  // Stage 1, levels and table values
  logic        wipe_valid;
  wipe_stage_t wipe;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wipe_valid <= 1'b0;
    end else begin
      wipe_valid <= take;
    end
  end

  // The sin table is the cos table shifted by eight entries
  always_ff @(posedge core_clk) begin
    if (take) begin
      wipe <= '{
          first: decimation_count == '0,
          last: group_last,
          final_sample: final_sample,
          i_level: sample_level(tap.code.i),
          q_level: sample_level(tap.code.q),
          cos_value: carrier_cos(table_index),
          sin_value: carrier_sin(table_index)
      };
    end
  end

  // Stage 2, carrier wipe
  logic                      sum_valid;
  sum_stage_t                sum_in;
  logic signed [WIPED_W-1:0] wiped_i;
  logic signed [WIPED_W-1:0] wiped_q;

  always_comb begin
    logic signed [WIPED_W-1:0] i_level;
    logic signed [WIPED_W-1:0] q_level;
    logic signed [WIPED_W-1:0] cos_value;
    logic signed [WIPED_W-1:0] sin_value;
    i_level   = WIPED_W'(wipe.i_level);
    q_level   = WIPED_W'(wipe.q_level);
    cos_value = WIPED_W'(wipe.cos_value);
    sin_value = WIPED_W'(wipe.sin_value);
    wiped_i   = i_level * cos_value + q_level * sin_value;
    wiped_q   = q_level * cos_value - i_level * sin_value;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= wipe_valid && !kill;
    end
  end

  always_ff @(posedge core_clk) begin
    if (wipe_valid) begin
      sum_in <= '{
          first: wipe.first,
          last: wipe.last,
          final_sample: wipe.final_sample,
          wiped_i: wiped_i,
          wiped_q: wiped_q
      };
    end
  end

  // Stage 3, integrate and dump
  logic                         code_valid;
  logic                         code_final;
  logic signed [SNAP_SUM_W-1:0] sum_i;
  logic signed [SNAP_SUM_W-1:0] sum_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      code_valid <= 1'b0;
    end else begin
      code_valid <= sum_valid && sum_in.last && !kill;
    end
  end

  always_ff @(posedge core_clk) begin
    if (sum_valid) begin
      sum_i      <= (sum_in.first ? '0 : sum_i) + SNAP_SUM_W'(sum_in.wiped_i);
      sum_q      <= (sum_in.first ? '0 : sum_q) + SNAP_SUM_W'(sum_in.wiped_q);
      code_final <= sum_in.final_sample;
    end
  end

  // Stage 4, requantize and pack
  logic signed [SNAP_SUM_W-1:0] threshold;
  logic signed [SNAP_SUM_W-1:0] neg_threshold;
  logic        [           3:0] snap_code;
  logic        [    SLOT_W-1:0] slot;
  logic        [    WORD_W-1:0] word;
  logic        [    WORD_W-1:0] word_complete;
  logic                         word_out;

  assign threshold = SNAP_SUM_W'(search_ingress_capture_cfg.threshold);

  always_ff @(posedge core_clk) begin
    neg_threshold <= -threshold;
  end

  // Bits 3:0 are Q sign, Q magnitude, I sign, I magnitude
  assign snap_code = {
    sum_q[SNAP_SUM_W-1],
    sum_q[SNAP_SUM_W-1] ? (sum_q <= neg_threshold) : (sum_q >= threshold),
    sum_i[SNAP_SUM_W-1],
    sum_i[SNAP_SUM_W-1] ? (sum_i <= neg_threshold) : (sum_i >= threshold)
  };

  always_comb begin
    word_complete = word;
    word_complete[4*slot+:4] = snap_code;
  end

  assign word_out = code_valid && !kill && (slot == '1 || code_final);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slot <= '0;
      word <= '0;
    end else if (state == IDLE || kill || word_out) begin
      slot <= '0;
      word <= '0;
    end else if (code_valid) begin
      slot <= slot + 1'b1;
      word <= word_complete;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ingress_search_snap_valid <= 1'b0;
    end else begin
      ingress_search_snap_valid <= word_out;
    end
  end

  always_ff @(posedge core_clk) begin
    if (word_out) ingress_search_snap_data <= word_complete;
  end

  assign pipeline_busy = wipe_valid || sum_valid || code_valid;

endmodule
