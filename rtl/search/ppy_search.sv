// Code-Doppler search over a captured snapshot
//
// ACQ commands are checked on arrival and wait in a queue of four. A search
// captures its snapshot through the ingress writer unless it reuses the last
// one, then replays it once per Doppler bin and group of code phases while the
// lane array, power unit and peak scanner run behind. The result goes out as a
// REC_ACQ record and into a table of the last four results for TRK handoff.
module ppy_search
  import ppy_pkg::*;
  import ppy_search_pkg::*;
#(
    parameter int NUM_LANES = 512
) (
    input logic core_clk,
    input logic core_rst_n,

    // Commands, acknowledgments and records
    input  logic    host_search_cmd_valid,
    output logic    search_host_cmd_ready,
    input  cmd_t    host_search_cmd,
    output logic    search_host_ack_valid,
    input  logic    host_search_ack_ready,
    output ack_t    search_host_ack,
    output logic    search_host_record_valid,
    input  logic    host_search_record_ready,
    output record_t search_host_record,

    input  logic [THRESHOLD_W-1:0] host_search_threshold,
    output logic                   search_host_snapshot_valid,
    output logic                   search_host_acq_done,

    // Snapshot capture
    output logic                      search_ingress_capture_start,
    output capture_cfg_t              search_ingress_capture_cfg,
    output logic                      search_ingress_capture_abort,
    input  logic                      ingress_search_capture_started,
    input  sample_time_t              ingress_search_capture_s0,
    input  logic                      ingress_search_snap_valid,
    input  logic         [WORD_W-1:0] ingress_search_snap_data,
    input  logic                      ingress_search_capture_done,
    input  logic                      ingress_search_capture_aborted,
    input  logic                      ingress_search_gap,

    // Code table reads
    output logic                      search_code_read_valid,
    input  logic                      code_search_read_ready,
    output logic [PRIMARY_ADDR_W-1:0] search_code_read_addr,
    input  logic                      code_search_read_data_valid,
    input  logic [        WORD_W-1:0] code_search_read_data,

    // Handoff lookups
    input  logic                         mgr_search_lookup_valid,
    input  logic         [ACQ_TAG_W-1:0] mgr_search_lookup_tag,
    input  logic         [          1:0] mgr_search_lookup_peak,
    output logic                         search_mgr_lookup_valid,
    output logic                         search_mgr_lookup_found,
    output acq_handoff_t                 search_mgr_lookup
);

  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int MIN_COHERENT = NUM_LANES + 64;
  localparam int TAG_W = 3;
  localparam int ACK_COUNT_W = $clog2(ACK_FIFO_DEPTH + 1);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int PRODUCT_W = 66;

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
    S_HANDOFF_DOPPLER,
    S_HANDOFF_CODE,
    S_HANDOFF_RATE,
    S_HANDOFF_PHASE,
    S_RECORD
  } state_e;

  // ---------------------------------------------------------------------
  // Command check pipeline

  typedef struct packed {
    logic                          is_abort;
    ack_status_e                   status;
    acq_fields_t                   fields;
    logic [DECIMATION_W-1:0]       decimation;
    logic [COHERENT_SAMPLES_W-1:0] coherent_samples;
    logic [31:0]                   snap_samples;
    logic [PHASE_SAMPLES_W-1:0]    folded_phases;
  } check_t;

  logic check1_valid_q;
  logic check2_valid_q;
  check_t check1_q;
  check_t check2_q;
  logic [21:0] check1_tcoh_len_q;
  acq_fields_t fields_in;
  ack_status_e status1;
  ack_status_e status2;
  logic [SHIFT_W-1:0] power_shift2;

  // Acks
  ack_t ack_fifo_q[ACK_FIFO_DEPTH];
  logic [$clog2(ACK_FIFO_DEPTH)-1:0] ack_read_q;
  logic [$clog2(ACK_FIFO_DEPTH)-1:0] ack_write_q;
  logic [ACK_COUNT_W-1:0] ack_count_q;
  logic ack_push;
  ack_t ack_in;
  logic ack_pop;

  // Queue
  acq_job_t queue_q[QUEUE_DEPTH];
  logic [$clog2(QUEUE_DEPTH)-1:0] queue_read_q;
  logic [$clog2(QUEUE_DEPTH)-1:0] queue_write_q;
  logic [QUEUE_COUNT_W-1:0] queue_count_q;
  logic queue_push;
  logic queue_pop;
  acq_job_t job_in;
  logic abort_drain_q;

  // Running search
  state_e state_q;
  acq_job_t job_q;
  logic abort_now;
  logic kill;
  logic gap_kill;
  logic truncated_q;
  logic gap_flag_q;
  logic job_aborted_q;
  logic starting;

  // Snapshot
  logic snapshot_valid_q;
  logic [DECIMATION_W-1:0] snap_decimation_q;
  logic [SNAP_SAMPLES_W-1:0] snap_samples_q;
  sample_time_t snap_s0_q;
  logic [SNAP_ADDR_W-1:0] snap_write_addr_q;
  logic snap_en;
  logic snap_we;
  logic [SNAP_ADDR_W-1:0] snap_addr;
  logic [WORD_W-1:0] snap_rdata;

  // Serial multiplier
  logic mul_start;
  logic signed [RATE_W-1:0] mul_a;
  logic [31:0] mul_b;
  logic mul_busy_q;
  logic [2:0] mul_step_q;
  logic signed [RATE_W-1:0] mul_a_q;
  logic [31:0] mul_b_q;
  logic signed [RATE_W+8:0] mul_partial_q;
  logic mul_partial_valid_q;
  logic [2:0] mul_partial_step_q;
  logic signed [PRODUCT_W-1:0] mul_product_q;
  logic mul_done;
  logic mul_issued_q;

  // Bins and passes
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

  logic [SNAP_SAMPLES_W-1:0] sample_q;
  logic [COHERENT_SAMPLES_W-1:0] interval_sample_q;
  logic [7:0] interval_q;
  logic pass_start;
  logic sample_last_of_pass;
  logic next_is_new_bin;
  logic more_groups;
  logic [LANE_W:0] lanes_per_pass;
  logic [PHASE_SAMPLES_W-1:0] first_phase_q;

  // Replay stage registered behind the RAM read
  logic replay_valid_q;
  logic replay_pass_first_q;
  logic replay_interval_first_q;
  logic replay_interval_last_q;
  logic [TAG_W-1:0] replay_tag_q;
  logic [3:0] replay_slot_q;
  logic [FREQ_W-1:0] replay_carrier_q;
  logic signed [SNAP_LEVEL_W-1:0] replay_i;
  logic signed [SNAP_LEVEL_W-1:0] replay_q;
  logic [3:0] replay_code;

  // Replica control
  logic preload_fresh;
  logic preload_copy;
  logic preload_done;
  logic shadow_shift;
  logic signed [REPLICA_W-1:0] shadow_value;
  logic replica_swap;
  logic running_ready;
  logic signed [REPLICA_W-1:0] running_value;
  logic preload_pending_q;

  // Lanes, power and peaks
  logic lanes_clk;
  logic lanes_enable;
  logic unload_valid;
  logic [LANE_W-1:0] unload_lane;
  logic [TAG_W-1:0] unload_tag;
  logic signed [COHERENT_W-1:0] unload_i;
  logic signed [COHERENT_W-1:0] unload_q;
  logic bank_done;
  logic bank_done_index;
  logic scan_read;
  logic scan_bank;
  logic [LANE_W-1:0] scan_lane;
  logic [NONCOHERENT_W-1:0] scan_data;
  logic scan_busy;
  logic peaks_clear;
  logic peaks_sort;
  peak_t [NUM_PEAKS-1:0] peaks;
  logic [NOISE_W-1:0] noise_sum;
  logic [CELL_COUNT_W-1:0] cell_count;

  typedef struct packed {
    logic [BIN_W-1:0]  bin;
    logic              new_bin;
    logic [LANE_W:0]   cells;
    logic [RATE_W-1:0] rate;
  } pass_info_t;
  pass_info_t pass_info_q[2];

  logic lanes_busy;
  logic bank_pending_q;

  // Counters
  logic [PASS_COUNT_W-1:0] pass_count_q;
  logic [CYCLE_COUNT_W-1:0] cycle_count_q;
  logic counting_q;

  // Handoff and table
  logic [1:0] handoff_peak_q;
  logic [FREQ_W-1:0] handoff_doppler_q[NUM_PEAKS];
  logic [CHIP_W-1:0] handoff_chip_q[NUM_PEAKS];
  logic [CODE_FRAC_W-1:0] handoff_frac_q[NUM_PEAKS];
  logic [FREQ_W-1:0] handoff_code_doppler_q;

  typedef struct packed {
    logic                   valid;
    logic [ACQ_TAG_W-1:0]   tag;
    sample_time_t           s0;
    logic [CODE_SLOT_W-1:0] code_slot;
    logic [CHIP_W-1:0]      code_len;
    logic [DESC_W-1:0]      desc_index;
    logic [NUM_PEAKS-1:0]   peak_valid;
  } table_entry_t;

  table_entry_t table_q[TABLE_DEPTH];
  logic [FREQ_W-1:0] table_doppler_q[TABLE_DEPTH][NUM_PEAKS];
  logic [CHIP_W-1:0] table_chip_q[TABLE_DEPTH][NUM_PEAKS];
  logic [CODE_FRAC_W-1:0] table_frac_q[TABLE_DEPTH][NUM_PEAKS];
  logic [$clog2(TABLE_DEPTH)-1:0] table_next_q;
  logic table_write;

  logic record_valid_q;
  record_t record_q;
  logic acq_done_q;

  function automatic logic signed [SNAP_LEVEL_W-1:0] snap_level(logic sign, logic magnitude);
    logic signed [SNAP_LEVEL_W-1:0] size;
    size = magnitude ? SNAP_LEVEL_W'(3) : SNAP_LEVEL_W'(1);
    return sign ? -size : size;
  endfunction

  // ---------------------------------------------------------------------
  // Command decode and checks

  always_comb begin
    fields_in = '0;
    fields_in.cmd_id = host_search_cmd.cmd_id;
    fields_in.tag = host_search_cmd.args[0][15:0];
    fields_in.desc = host_search_cmd.desc;
    fields_in.desc_index = host_search_cmd.args[0][18:16];
    fields_in.code_slot = host_search_cmd.args[0][27:20];
    fields_in.spc_log = host_search_cmd.args[0][29:28];
    fields_in.fold_log = host_search_cmd.args[0][31:30];
    fields_in.code_len = host_search_cmd.args[1][13:0];
    fields_in.nnc = host_search_cmd.args[1][23:16];
    fields_in.tcoh = host_search_cmd.args[1][31:24];
    fields_in.first_doppler = host_search_cmd.args[2];
    fields_in.step_doppler = host_search_cmd.args[3];
    fields_in.bin_count = host_search_cmd.args[4][7:0];
    fields_in.sideband = host_search_cmd.args[4][8];
    fields_in.reuse = host_search_cmd.args[4][9];
    fields_in.window = host_search_cmd.args[4][10];
    fields_in.window_start = host_search_cmd.args[5][13:0];
    fields_in.window_length = host_search_cmd.args[5][29:16];
  end

  // First stage: field checks that need no product
  always_comb begin
    logic [SPC_IN_W-1:0] spc_in;
    logic [2:0] spc_mask;
    logic [2:0] fold_mask;
    logic [19:0] code_end;
    spc_in = fields_in.desc.samples_per_chip;
    spc_mask = 3'((1 << fields_in.spc_log) - 1);
    fold_mask = 3'((1 << fields_in.fold_log) - 1);
    code_end = {fields_in.code_slot, 11'b0} + 20'(fields_in.code_len);
    if (spc_in == '0 || fields_in.spc_log == 2'd3 || (spc_in[2:0] & spc_mask) != '0)
      status1 = ACK_BAD_DESCRIPTOR;
    else if (fields_in.code_len == '0 || code_end > 20'd524288) status1 = ACK_BAD_CODE;
    else if (fields_in.fold_log == 2'd3 || (fields_in.code_len[2:0] & fold_mask) != '0 ||
             fields_in.bin_count == '0 || fields_in.nnc == '0 ||
             (fields_in.sideband && fields_in.spc_log != 2'd2) ||
             (fields_in.window && (fields_in.window_start >= fields_in.code_len ||
              fields_in.window_length == '0 ||
              (16'(fields_in.window_length) << fields_in.fold_log) > 16'(fields_in.code_len))))
      status1 = ACK_BAD_SEARCH;
    else if (fields_in.tcoh == '0) status1 = ACK_BAD_TCOH;
    else status1 = ACK_OK;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      check1_valid_q <= 1'b0;
      check2_valid_q <= 1'b0;
    end else begin
      check1_valid_q <= host_search_cmd_valid && search_host_cmd_ready;
      check2_valid_q <= check1_valid_q;
    end
  end

  always_ff @(posedge core_clk) begin
    check1_q.is_abort <= host_search_cmd.opcode == OP_ABORT;
    check1_q.status <= (host_search_cmd.opcode == OP_ACQ) ? status1 :
        (host_search_cmd.opcode == OP_ABORT) ? ACK_OK : ACK_BAD_OPCODE;
    check1_q.fields <= fields_in;
    check1_q.decimation <= DECIMATION_W'(fields_in.desc.samples_per_chip >> fields_in.spc_log);
    check1_tcoh_len_q <= 22'(fields_in.tcoh) * 22'(fields_in.code_len);
    check1_q.folded_phases <= PHASE_SAMPLES_W'((18'(fields_in.code_len) << fields_in.spc_log)
        >> fields_in.fold_log);
    check1_q.coherent_samples <= '0;
    check1_q.snap_samples <= '0;

    check2_q <= check1_q;
    check2_q.coherent_samples <= COHERENT_SAMPLES_W'(check1_tcoh_len_q) << check1_q.fields.spc_log;
    check2_q.snap_samples <= 32'(24'(check1_tcoh_len_q) << check1_q.fields.spc_log) *
        32'(check1_q.fields.nnc);
  end

  // Second stage: coherent interval and snapshot size, then the queue
  always_comb begin
    if (check2_q.status != ACK_OK || check2_q.is_abort) status2 = check2_q.status;
    else if (check2_q.coherent_samples < COHERENT_SAMPLES_W'(MIN_COHERENT)) status2 = ACK_BAD_TCOH;
    else if (check2_q.snap_samples > 32'(MAX_SNAP_SAMPLES)) status2 = ACK_BAD_SEARCH;
    else if (queue_count_q == QUEUE_COUNT_W'(QUEUE_DEPTH)) status2 = ACK_BUSY;
    else status2 = ACK_OK;
  end

  // Power shift from the bit length of T
  always_comb begin
    int length;
    length = 0;
    for (int bit_index = 0; bit_index < COHERENT_SAMPLES_W; bit_index++) begin
      if (check2_q.coherent_samples[bit_index]) length = bit_index + 1;
    end
    power_shift2 = (length / 2 >= 1) ? SHIFT_W'(length / 2 - 1) : '0;
  end

  always_comb begin
    job_in = '0;
    job_in.fields = check2_q.fields;
    job_in.decimation = check2_q.decimation;
    job_in.coherent_samples = check2_q.coherent_samples;
    job_in.snap_samples = SNAP_SAMPLES_W'(check2_q.snap_samples);
    job_in.folded_phases = check2_q.folded_phases;
    job_in.first_phase = check2_q.fields.window ?
        PHASE_SAMPLES_W'(check2_q.fields.window_start) << check2_q.fields.spc_log : '0;
    job_in.searched_phases = check2_q.fields.window ?
        PHASE_SAMPLES_W'(check2_q.fields.window_length) << check2_q.fields.spc_log :
        check2_q.folded_phases;
    job_in.power_shift = power_shift2;
  end

  assign abort_now = check2_valid_q && check2_q.is_abort;
  assign queue_push = check2_valid_q && !check2_q.is_abort && status2 == ACK_OK;

  // One command in the check pipeline at a time, and room for the most
  // acknowledgments one command can cause (an ABORT with a full queue).
  assign search_host_cmd_ready = !check1_valid_q && !check2_valid_q && !abort_drain_q &&
      ack_count_q <= ACK_COUNT_W'(1);

  // ---------------------------------------------------------------------
  // Acknowledgments

  function automatic ack_t make_ack(logic [CMD_ID_W-1:0] cmd_id, opcode_e opcode,
                                    ack_status_e status, logic [15:0] detail);
    ack_t ack;
    ack = '0;
    ack.cmd_id = cmd_id;
    ack.opcode = opcode;
    ack.status = status;
    ack.detail = detail;
    return ack;
  endfunction

  logic sequencer_ack;
  ack_status_e sequencer_ack_status;
  logic sequencer_ack_wait;

  always_comb begin
    ack_push = 1'b0;
    ack_in = '0;
    sequencer_ack_wait = 1'b0;
    if (check2_valid_q && (status2 != ACK_OK || check2_q.is_abort)) begin
      ack_push = 1'b1;
      ack_in = make_ack(
        check2_q.fields.cmd_id,
        check2_q.is_abort ? OP_ABORT : OP_ACQ,
        status2,
        check2_q.is_abort ? 16'h0 : check2_q.fields.tag
      );
      if (check2_q.status == ACK_BAD_OPCODE) ack_in.opcode = OP_NOP;
    end else if (abort_drain_q && queue_count_q != '0) begin
      ack_push = 1'b1;
      ack_in = make_ack(queue_q[queue_read_q].fields.cmd_id, OP_ACQ, ACK_ABORTED,
                        queue_q[queue_read_q].fields.tag);
    end else if (sequencer_ack) begin
      ack_push = ack_count_q != ACK_COUNT_W'(ACK_FIFO_DEPTH);
      ack_in   = make_ack(job_q.fields.cmd_id, OP_ACQ, sequencer_ack_status, job_q.fields.tag);
    end
    sequencer_ack_wait = sequencer_ack && !(ack_push && ack_in.cmd_id == job_q.fields.cmd_id &&
        !check2_valid_q && !(abort_drain_q && queue_count_q != '0));
  end

  assign ack_pop = search_host_ack_valid && host_search_ack_ready;
  assign search_host_ack_valid = ack_count_q != '0;
  assign search_host_ack = ack_fifo_q[ack_read_q];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ack_read_q  <= '0;
      ack_write_q <= '0;
      ack_count_q <= '0;
    end else begin
      if (ack_push) ack_write_q <= ack_write_q + 1'b1;
      if (ack_pop) ack_read_q <= ack_read_q + 1'b1;
      ack_count_q <= ack_count_q + ACK_COUNT_W'(ack_push) - ACK_COUNT_W'(ack_pop);
    end
  end

  always_ff @(posedge core_clk) begin
    if (ack_push) ack_fifo_q[ack_write_q] <= ack_in;
  end

  // ---------------------------------------------------------------------
  // Queue

  assign queue_pop = (abort_drain_q && queue_count_q != '0 && !check2_valid_q) ||
      (state_q == S_IDLE && queue_count_q != '0 && !abort_drain_q);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
      abort_drain_q <= 1'b0;
    end else begin
      if (queue_push) queue_write_q <= queue_write_q + 1'b1;
      if (queue_pop) queue_read_q <= queue_read_q + 1'b1;
      queue_count_q <= queue_count_q + QUEUE_COUNT_W'(queue_push) - QUEUE_COUNT_W'(queue_pop);
      if (abort_now) abort_drain_q <= 1'b1;
      else if (abort_drain_q && (queue_count_q == '0 ||
               (queue_count_q == QUEUE_COUNT_W'(1) && queue_pop)))
        abort_drain_q <= 1'b0;
    end
  end

  always_ff @(posedge core_clk) begin
    if (queue_push) queue_q[queue_write_q] <= job_in;
  end

  // ---------------------------------------------------------------------
  // Serial multiplier, a signed operand times an unsigned 32-bit operand
  // eight bits per clock, with the partial product registered before the add

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mul_busy_q <= 1'b0;
      mul_step_q <= '0;
      mul_partial_valid_q <= 1'b0;
      mul_partial_step_q <= '0;
    end else begin
      mul_partial_valid_q <= mul_busy_q;
      mul_partial_step_q  <= mul_step_q;
      if (mul_start) begin
        mul_busy_q <= 1'b1;
        mul_step_q <= '0;
      end else if (mul_busy_q) begin
        mul_step_q <= mul_step_q + 1'b1;
        if (mul_step_q == 3'd3) mul_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    logic signed [RATE_W+8:0] byte_value;
    if (mul_start) begin
      mul_a_q <= mul_a;
      mul_b_q <= mul_b;
      mul_product_q <= '0;
    end else if (mul_partial_valid_q) begin
      mul_product_q <= mul_product_q + (PRODUCT_W'(mul_partial_q) <<< (8 * mul_partial_step_q));
    end
    byte_value = (RATE_W + 9)'({1'b0, mul_b_q[8*mul_step_q+:8]});
    mul_partial_q <= (RATE_W + 9)'(mul_a_q) * byte_value;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) mul_done <= 1'b0;
    else mul_done <= mul_partial_valid_q && mul_partial_step_q == 3'd3;
  end

  // ---------------------------------------------------------------------
  // Snapshot RAM, written by the capture and read one word a clock in passes

  assign snap_we   = state_q == S_CAPTURE && ingress_search_snap_valid;
  assign snap_en   = snap_we || (pass_running_q);
  assign snap_addr = snap_we ? snap_write_addr_q : SNAP_ADDR_W'(sample_q >> 4);

  ppy_ram_1p #(
      .DEPTH(SNAP_WORDS),
      .WIDTH(WORD_W)
  ) u_snapshot (
      .clk  (core_clk),
      .en   (snap_en),
      .we   (snap_we),
      .addr (snap_addr),
      .wdata(ingress_search_snap_data),
      .rdata(snap_rdata)
  );

  // ---------------------------------------------------------------------
  // Sequencer

  assign gap_kill = ingress_search_gap && state_q inside {S_FIRST_PHASE, S_SIDEBAND,
      S_SETUP_CARRIER, S_SETUP_DOPPLER, S_SETUP_RATE, S_PRELOAD, S_PASSES, S_DRAIN, S_SORT,
      S_HANDOFF_DOPPLER, S_HANDOFF_CODE, S_HANDOFF_RATE, S_HANDOFF_PHASE};
  assign kill = (abort_now && !(state_q inside {S_IDLE, S_RECORD})) || gap_kill;

  assign lanes_per_pass = job_q.fields.sideband ? (LANE_W + 1)'(NUM_LANES / 2) :
      (LANE_W + 1)'(NUM_LANES);
  assign more_groups = remaining_q > (PHASE_SAMPLES_W + 1)'(lanes_per_pass);
  assign next_is_new_bin = !more_groups;
  assign sample_last_of_pass = sample_q == job_q.snap_samples - 1'b1;
  assign pass_start = pass_running_q && sample_q == '0;

  assign starting = state_q inside {S_START, S_CAPTURE_REQUEST, S_CAPTURE};

  always_comb begin
    sequencer_ack = 1'b0;
    sequencer_ack_status = ACK_OK;
    case (state_q)
      S_START: begin
        if (job_q.fields.reuse) begin
          sequencer_ack = 1'b1;
          sequencer_ack_status = (snapshot_valid_q && snap_decimation_q == job_q.decimation &&
              snap_samples_q == job_q.snap_samples) ? ACK_OK : ACK_BAD_STATE;
        end
      end
      S_CAPTURE: begin
        if (ingress_search_capture_done) sequencer_ack = 1'b1;
        if (ingress_search_capture_aborted) begin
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

  // One product per visit of a multiplying state. The state moves on in the
  // clock after mul_done, so the issued flag must hold until then.
  assign mul_start = state_q inside {S_SIDEBAND, S_SETUP_CARRIER, S_SETUP_DOPPLER, S_SETUP_RATE,
                                     S_HANDOFF_DOPPLER, S_HANDOFF_CODE, S_HANDOFF_RATE} &&
      !mul_issued_q && !mul_busy_q && !mul_partial_valid_q && !mul_done && !setup_ready_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) mul_issued_q <= 1'b0;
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
      S_HANDOFF_DOPPLER: begin
        mul_a = RATE_W'(signed'(job_q.fields.step_doppler));
        mul_b = 32'(peaks[handoff_peak_q].bin);
      end
      S_HANDOFF_CODE: begin
        mul_a = RATE_W'(signed'(handoff_doppler_q[handoff_peak_q]));
        mul_b = job_q.fields.desc.carrier_ratio;
      end
      S_HANDOFF_RATE: begin
        mul_a = RATE_W'(signed'(job_q.fields.desc.chip_rate_word + handoff_code_doppler_q));
        mul_b = 32'(job_q.decimation - 1'b1);
      end
      default: ;
    endcase
  end

  // Setup results are latched by the setup states; setup_ready marks a
  // finished bin setup waiting for its preload.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q <= S_IDLE;
      snapshot_valid_q <= 1'b0;
      truncated_q <= 1'b0;
      gap_flag_q <= 1'b0;
      setup_ready_q <= 1'b0;
      pass_running_q <= 1'b0;
      counting_q <= 1'b0;
      record_valid_q <= 1'b0;
      acq_done_q <= 1'b0;
    end else begin
      acq_done_q <= 1'b0;
      if (record_valid_q && host_search_record_ready) record_valid_q <= 1'b0;
      if (ingress_search_gap) snapshot_valid_q <= 1'b0;

      case (state_q)
        S_IDLE: begin
          truncated_q <= 1'b0;
          gap_flag_q  <= 1'b0;
          if (queue_pop && !(abort_drain_q)) state_q <= S_START;
        end

        S_START: begin
          if (job_q.fields.reuse) begin
            if (!sequencer_ack_wait) begin
              state_q <= (sequencer_ack_status == ACK_OK) ? S_FIRST_PHASE : S_IDLE;
            end
          end else begin
            snapshot_valid_q <= 1'b0;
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
          if (ingress_search_capture_started) snap_s0_q <= ingress_search_capture_s0;
          if (sequencer_ack && !sequencer_ack_wait) begin
            if (sequencer_ack_status == ACK_OK) begin
              snapshot_valid_q <= 1'b1;
              snap_decimation_q <= job_q.decimation;
              snap_samples_q <= job_q.snap_samples;
              state_q <= S_FIRST_PHASE;
            end else begin
              state_q <= S_IDLE;
            end
          end
        end

        S_FIRST_PHASE: begin
          if (first_phase_q < job_q.folded_phases) state_q <= S_SIDEBAND;
        end

        S_SIDEBAND: begin
          if (mul_done) begin
            sideband_carrier_q <= FREQ_W'(mul_product_q);
            state_q <= S_SETUP_CARRIER;
          end
        end

        S_SETUP_CARRIER: begin
          if (mul_done) begin
            setup_carrier_q <= FREQ_W'(mul_product_q);
            state_q <= S_SETUP_DOPPLER;
          end
        end

        S_SETUP_DOPPLER: begin
          if (mul_done) begin
            setup_code_doppler_q <= FREQ_W'(mul_product_q >>> 32);
            state_q <= S_SETUP_RATE;
          end
        end

        S_SETUP_RATE: begin
          if (mul_done) begin
            setup_rate_q <= RATE_W'((PRODUCT_W'(1) << (32 - 32'(job_q.fields.spc_log))) +
                                    mul_product_q);
            setup_ready_q <= 1'b1;
            state_q <= pass_running_q ? S_PASSES : S_PRELOAD;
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
            state_q <= S_DRAIN;
          end else if (pass_start && next_is_new_bin && !pass_last_q) begin
            state_q <= S_SETUP_CARRIER;
          end
        end

        S_DRAIN: begin
          if (!lanes_busy && !scan_busy && !bank_pending_q) state_q <= S_SORT;
        end

        S_SORT: begin
          handoff_peak_q <= '0;
          state_q <= S_HANDOFF_DOPPLER;
        end

        S_HANDOFF_DOPPLER: begin
          if (mul_done) begin
            handoff_doppler_q[handoff_peak_q] <= job_q.fields.first_doppler + FREQ_W'(mul_product_q);
            state_q <= S_HANDOFF_CODE;
          end
        end

        S_HANDOFF_CODE: begin
          if (mul_done) begin
            handoff_code_doppler_q <= FREQ_W'(mul_product_q >>> 32);
            state_q <= S_HANDOFF_RATE;
          end
        end

        S_HANDOFF_RATE: begin
          if (mul_done) begin
            logic [63:0] correction;
            logic [CODE_FRAC_W:0] frac_diff;
            logic [CHIP_W:0] chip_diff;
            correction = 64'(mul_product_q >> 1);
            frac_diff = {1'b0, peaks[handoff_peak_q].frac} - {1'b0, correction[31:0]};
            chip_diff = {1'b0, peaks[handoff_peak_q].chip} - (CHIP_W + 1)'(correction[63:32]) -
                (CHIP_W + 1)'(frac_diff[CODE_FRAC_W]);
            handoff_frac_q[handoff_peak_q] <= frac_diff[CODE_FRAC_W-1:0];
            handoff_chip_q[handoff_peak_q] <= chip_diff[CHIP_W] ?
                CHIP_W'(chip_diff + (CHIP_W + 1)'(job_q.fields.code_len)) : CHIP_W'(chip_diff);
            state_q <= S_HANDOFF_PHASE;
          end
        end

        S_HANDOFF_PHASE: begin
          handoff_peak_q <= handoff_peak_q + 1'b1;
          state_q <= (handoff_peak_q == 2'd3) ? S_RECORD : S_HANDOFF_DOPPLER;
        end

        S_RECORD: begin
          if (!record_valid_q) begin
            record_valid_q <= 1'b1;
            acq_done_q <= 1'b1;
            counting_q <= 1'b0;
            state_q <= S_IDLE;
          end
        end

        default: state_q <= S_IDLE;
      endcase

      // ABORT and gap end the running search at once
      if (starting && job_aborted_q && !sequencer_ack_wait) state_q <= S_IDLE;
      if (kill) begin
        pass_running_q <= 1'b0;
        setup_ready_q  <= 1'b0;
        if (starting) begin
          if (state_q == S_CAPTURE) snapshot_valid_q <= 1'b0;
          state_q <= sequencer_ack_wait ? state_q : S_IDLE;
        end else begin
          truncated_q <= 1'b1;
          gap_flag_q <= gap_kill;
          state_q <= S_RECORD;
        end
      end
      if (ingress_search_gap) snapshot_valid_q <= 1'b0;
    end
  end

  // Window start modulo the folded phases, at most three subtractions
  always_ff @(posedge core_clk) begin
    if (state_q == S_START) first_phase_q <= job_q.first_phase;
    else if (state_q == S_FIRST_PHASE && first_phase_q >= job_q.folded_phases)
      first_phase_q <= first_phase_q - job_q.folded_phases;
  end

  // An ABORT that meets a starting ACQ whose acknowledgment must wait
  // behind other acknowledgments is remembered until that one goes out.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) job_aborted_q <= 1'b0;
    else if (state_q == S_IDLE) job_aborted_q <= 1'b0;
    else if (starting && abort_now) job_aborted_q <= 1'b1;
  end

  assign search_ingress_capture_start = state_q == S_CAPTURE_REQUEST && !abort_now && !job_aborted_q;
  assign search_ingress_capture_abort = abort_now && state_q == S_CAPTURE;
  assign search_ingress_capture_cfg = '{
          threshold: host_search_threshold,
          if_word: job_q.fields.desc.if_word,
          decimation: job_q.decimation,
          samples: job_q.snap_samples
      };
  assign search_host_snapshot_valid = snapshot_valid_q;
  assign search_host_acq_done = acq_done_q;

  always_ff @(posedge core_clk) begin
    if (state_q == S_IDLE && queue_pop) job_q <= queue_q[queue_read_q];
    if (state_q == S_CAPTURE && ingress_search_capture_started) snap_write_addr_q <= '0;
    else if (snap_we) snap_write_addr_q <= snap_write_addr_q + 1'b1;
  end

  // ---------------------------------------------------------------------
  // Bins, groups and the sample stream

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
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

  // Pass bookkeeping at the first sample of every pass
  logic start_first_pass;
  assign start_first_pass = state_q == S_PRELOAD && preload_done && !setup_ready_q;

  always_ff @(posedge core_clk) begin
    if (state_q == S_FIRST_PHASE) begin
      setup_bin_q <= '0;
      setup_doppler_q <= job_q.fields.first_doppler;
    end else if (state_q == S_SETUP_RATE && mul_done) begin
      setup_bin_q <= setup_bin_q + 1'b1;
      setup_doppler_q <= setup_doppler_q + job_q.fields.step_doppler;
    end
  end

  // The pass that the next sample opens
  logic opening_new_bin;
  logic opening;
  assign opening = start_first_pass || (pass_running_q && sample_last_of_pass && !pass_last_q);
  assign opening_new_bin = start_first_pass || next_is_new_bin;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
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
      pass_last_q <= (phases_left <= (PHASE_SAMPLES_W + 1)'(lanes_per_pass)) &&
          ((opening_new_bin ? setup_bin_q : pass_bin_q + 1'b1) == job_q.fields.bin_count);
      pass_bank_q <= !pass_bank_q;
      pass_count_q <= pass_count_q + 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (pass_start) begin
      pass_info_q[pass_bank_q] <= '{
          bin: pass_bin_q,
          new_bin: pass_new_bin_q,
          cells: pass_cells_q,
          rate: pass_rate_q
      };
    end
  end

  // Preloads: a fresh start for a new bin once its setup is ready, or a
  // copy of the running unit one clock after a pass opens the next group.
  assign preload_fresh = setup_ready_q && !preload_pending_q &&
      (state_q == S_PRELOAD || (state_q == S_PASSES && pass_running_q && sample_q != '0));
  assign preload_copy = pass_running_q && sample_q == SNAP_SAMPLES_W'(1) && more_groups &&
      !pass_last_q;
  // The running unit changes after the last sample of a pass has taken its
  // replica value, one clock after the pass boundary is read from the RAM.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) replica_swap <= 1'b0;
    else replica_swap <= opening && !kill;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) preload_pending_q <= 1'b0;
    else if (kill || state_q == S_IDLE) preload_pending_q <= 1'b0;
    else if (preload_fresh || preload_copy) preload_pending_q <= 1'b1;
    else if (opening) preload_pending_q <= 1'b0;
  end

  // Replay stage behind the RAM read
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      replay_valid_q <= 1'b0;
      replay_pass_first_q <= 1'b0;
    end else begin
      replay_valid_q <= pass_running_q && !kill;
      replay_pass_first_q <= pass_start && !kill;
    end
  end

  always_ff @(posedge core_clk) begin
    replay_interval_first_q <= interval_sample_q == '0;
    replay_interval_last_q <= interval_sample_q == job_q.coherent_samples - 1'b1;
    replay_tag_q <= {pass_bank_q, interval_q == '0, interval_q == job_q.fields.nnc - 1'b1};
    replay_slot_q <= sample_q[3:0];
    replay_carrier_q <= pass_carrier_q;
  end

  assign replay_code = 4'(snap_rdata >> (4 * replay_slot_q));
  assign replay_i = snap_level(replay_code[1], replay_code[0]);
  assign replay_q = snap_level(replay_code[3], replay_code[2]);

  // ---------------------------------------------------------------------
  // Replica, lanes, power and peaks

  ppy_search_replica u_replica (
      .clk(core_clk),
      .rst_n(core_rst_n),
      .flush(kill),
      .code_slot(job_q.fields.code_slot),
      .code_len(job_q.fields.code_len),
      .fold_log(job_q.fields.fold_log),
      .boc(job_q.fields.desc.modulation != MOD_BPSK && !job_q.fields.sideband),
      .preload_fresh(preload_fresh),
      .preload_copy(preload_copy),
      .preload_chip(job_q.fields.window ? job_q.fields.window_start : '0),
      .preload_rate(setup_rate_q),
      .preload_count(PHASE_SAMPLES_W'(lanes_per_pass)),
      .shadow_shift(shadow_shift),
      .shadow_value(shadow_value),
      .preload_done(preload_done),
      .swap(replica_swap),
      .advance(replay_valid_q),
      .running_ready(running_ready),
      .running_value(running_value),
      .search_code_read_valid(search_code_read_valid),
      .code_search_read_ready(code_search_read_ready),
      .search_code_read_addr(search_code_read_addr),
      .code_search_read_data_valid(code_search_read_data_valid),
      .code_search_read_data(code_search_read_data)
  );

  assign lanes_enable = state_q != S_IDLE;

  ppy_clock_gate u_lanes_gate (
      .clk        (core_clk),
      .enable     (lanes_enable),
      .test_enable(1'b0),
      .gated_clk  (lanes_clk)
  );

  ppy_search_lanes #(
      .NUM_LANES(NUM_LANES),
      .TAG_W    (TAG_W)
  ) u_lanes (
      .clk           (lanes_clk),
      .rst_n         (core_rst_n),
      .flush         (kill),
      .sideband      (job_q.fields.sideband),
      .sample_valid  (replay_valid_q),
      .pass_first    (replay_pass_first_q),
      .interval_first(replay_interval_first_q),
      .interval_last (replay_interval_last_q),
      .interval_tag  (replay_tag_q),
      .sample_i      (replay_i),
      .sample_q      (replay_q),
      .carrier_low   (replay_carrier_q + (job_q.fields.sideband ? sideband_carrier_q : '0)),
      .carrier_high  (replay_carrier_q - sideband_carrier_q),
      .replica_top   (running_value),
      .shadow_shift  (shadow_shift),
      .shadow_value  (shadow_value),
      .unload_valid  (unload_valid),
      .unload_lane   (unload_lane),
      .unload_tag    (unload_tag),
      .unload_i      (unload_i),
      .unload_q      (unload_q)
  );

  ppy_search_power #(
      .NUM_LANES(NUM_LANES)
  ) u_power (
      .clk                  (core_clk),
      .rst_n                (core_rst_n),
      .flush                (kill),
      .power_shift          (job_q.power_shift),
      .unload_valid         (unload_valid),
      .unload_lane          (unload_lane),
      .unload_bank          (unload_tag[2]),
      .unload_first_interval(unload_tag[1]),
      .unload_last_interval (unload_tag[0]),
      .unload_i             (unload_i),
      .unload_q             (unload_q),
      .bank_done            (bank_done),
      .bank_done_index      (bank_done_index),
      .scan_read            (scan_read),
      .scan_bank            (scan_bank),
      .scan_lane            (scan_lane),
      .scan_data            (scan_data)
  );

  assign peaks_clear = state_q == S_FIRST_PHASE;
  assign peaks_sort  = state_q == S_SORT;

  ppy_search_peaks #(
      .NUM_LANES(NUM_LANES)
  ) u_peaks (
      .clk          (core_clk),
      .rst_n        (core_rst_n),
      .clear        (peaks_clear || kill),
      .sideband     (job_q.fields.sideband),
      .spc          (3'(1 << job_q.fields.spc_log)),
      .folded_phases(job_q.folded_phases),
      .first_phase  (first_phase_q),
      .first_chip   (job_q.fields.window ? job_q.fields.window_start : '0),
      .code_len     (job_q.fields.code_len),
      .scan_start   (bank_done),
      .scan_bank    (bank_done_index),
      .scan_bin     (pass_info_q[bank_done_index].bin),
      .scan_new_bin (pass_info_q[bank_done_index].new_bin),
      .scan_cells   (pass_info_q[bank_done_index].cells),
      .scan_rate    (pass_info_q[bank_done_index].rate),
      .scan_busy    (scan_busy),
      .read_valid   (scan_read),
      .read_bank    (scan_bank),
      .read_lane    (scan_lane),
      .read_data    (scan_data),
      .sort         (peaks_sort),
      .peaks        (peaks),
      .noise_sum    (noise_sum),
      .cell_count   (cell_count)
  );

  assign lanes_busy = replay_valid_q || unload_valid;

  // ---------------------------------------------------------------------
  // Record and result table

  function automatic logic [15:0] value_field(logic [NONCOHERENT_W-1:0] value);
    int length;
    int exponent;
    length = 0;
    for (int bit_index = 0; bit_index < NONCOHERENT_W; bit_index++) begin
      if (value[bit_index]) length = bit_index + 1;
    end
    exponent = (length > VALUE_MANTISSA_W) ? length - VALUE_MANTISSA_W : 0;
    return {VALUE_EXPONENT_W'(exponent), VALUE_MANTISSA_W'(value >> exponent)};
  endfunction

  always_ff @(posedge core_clk) begin
    if (state_q == S_RECORD && !record_valid_q) begin
      record_q <= '0;
      record_q.rtype <= REC_ACQ;
      record_q.sample_time <= snap_s0_q;
      record_q.flags <= FLAGS_W'({gap_flag_q, truncated_q, 1'b0});
      for (int peak = 0; peak < NUM_PEAKS; peak++) begin
        logic valid;
        valid = peaks[peak].valid && !truncated_q;
        record_q.payload[64*peak+:64] <= valid ? {value_field(
            peaks[peak].value
        ), 3'b0, 1'b1, 4'b0, peaks[peak].bin, peaks[peak].phase, peaks[peak].phase} : 64'h0;
      end
      record_q.payload[256+:64] <= {cell_count, noise_sum};
      record_q.payload[320+:64] <= {30'(cycle_count_q >> 6), pass_count_q, job_q.fields.tag};
    end
  end

  assign search_host_record_valid = record_valid_q;
  assign search_host_record = record_q;

  assign table_write = state_q == S_RECORD && !record_valid_q && !truncated_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int entry = 0; entry < TABLE_DEPTH; entry++) table_q[entry].valid <= 1'b0;
      table_next_q <= '0;
    end else begin
      if (table_write) begin
        table_q[table_next_q] <= '{
            valid: 1'b1,
            tag: job_q.fields.tag,
            s0: snap_s0_q,
            code_slot: job_q.fields.code_slot,
            code_len: job_q.fields.code_len,
            desc_index: job_q.fields.desc_index,
            peak_valid: {peaks[3].valid, peaks[2].valid, peaks[1].valid, peaks[0].valid}
        };
        table_next_q <= table_next_q + 1'b1;
      end
      if (ingress_search_gap) begin
        for (int entry = 0; entry < TABLE_DEPTH; entry++) table_q[entry].valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (table_write) begin
      for (int peak = 0; peak < NUM_PEAKS; peak++) begin
        table_doppler_q[table_next_q][peak] <= handoff_doppler_q[peak];
        table_chip_q[table_next_q][peak] <= handoff_chip_q[peak];
        table_frac_q[table_next_q][peak] <= handoff_frac_q[peak];
      end
    end
  end

  // Lookup, the newest entry wins a duplicate tag
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      search_mgr_lookup_valid <= 1'b0;
      search_mgr_lookup_found <= 1'b0;
      search_mgr_lookup <= '0;
    end else begin
      search_mgr_lookup_valid <= mgr_search_lookup_valid;
      if (mgr_search_lookup_valid) begin
        logic found;
        acq_handoff_t result;
        found  = 1'b0;
        result = '0;
        for (int age = 1; age <= TABLE_DEPTH; age++) begin
          logic [$clog2(TABLE_DEPTH)-1:0] entry;
          entry = table_next_q - ($clog2(TABLE_DEPTH))'(age);
          if (!found && table_q[entry].valid && table_q[entry].tag == mgr_search_lookup_tag &&
              table_q[entry].peak_valid[mgr_search_lookup_peak]) begin
            found = 1'b1;
            result = '{
                ref_time: table_q[entry].s0,
                code_slot: table_q[entry].code_slot,
                code_len: table_q[entry].code_len,
                desc_index: table_q[entry].desc_index,
                chip: table_chip_q[entry][mgr_search_lookup_peak],
                frac: table_frac_q[entry][mgr_search_lookup_peak],
                doppler: table_doppler_q[entry][mgr_search_lookup_peak]
            };
          end
        end
        search_mgr_lookup_found <= found;
        search_mgr_lookup <= result;
      end
    end
  end

endmodule
