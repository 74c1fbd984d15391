// Code-Doppler search over a captured snapshot
//
// ACQ commands are checked on arrival and wait in a queue of four. A search
// captures its snapshot through the ingress writer unless it reuses the last
// one, then replays it once per Doppler bin and group of code phases while the
// lane array, power unit and peak scanner run behind. Post-passes unfold and
// refine the peaks found. The result goes out as a REC_ACQ record and into a
// table of the last four results for TRK handoff.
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
  localparam int TAG_W = 3;

  // Commands and the running search
  logic abort_now;
  logic sequencer_idle;
  logic job_start;
  acq_job_t job_head;
  // The sequencer keeps its own copy of the job, so some fields go unread here
  /* verilator lint_off UNUSEDSIGNAL */
  acq_job_t job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sequencer_ack;
  ack_status_e sequencer_ack_status;
  logic sequencer_ack_wait;
  logic [2:0] queue_count;
  logic [3:0] ack_count;
  logic kill;

  // Snapshot and replay
  logic snapshot_capturing;
  logic snapshot_invalidate;
  logic snapshot_commit;
  logic [DECIMATION_W-1:0] snapshot_decimation;
  logic [SNAP_SAMPLES_W-1:0] snapshot_samples;
  sample_time_t snapshot_s0;
  logic snapshot_read;
  logic [SNAP_SAMPLES_W-1:0] snapshot_read_sample;
  logic replay_valid;
  logic replay_pass_first;
  logic replay_interval_first;
  logic replay_interval_last;
  logic [TAG_W-1:0] replay_tag;
  logic [FREQ_W-1:0] replay_carrier;
  logic [FREQ_W-1:0] sideband_carrier;
  logic signed [SNAP_LEVEL_W-1:0] replay_i;
  logic signed [SNAP_LEVEL_W-1:0] replay_q;

  // Replica
  logic preload_fresh;
  logic preload_copy;
  logic [RATE_W-1:0] preload_rate;
  logic [PHASE_SAMPLES_W-1:0] preload_count;
  logic preload_done;
  logic shadow_shift;
  logic signed [REPLICA_W-1:0] shadow_value[NUM_STREAMS];
  logic replica_swap;
  logic running_ready;
  logic signed [REPLICA_W-1:0] running_value[NUM_STREAMS];

  // Lanes, power and peaks
  logic lanes_clk;
  logic lanes_enable;
  lane_split_t lane_split;
  logic [FREQ_W-1:0] segment_carrier[NUM_SEGMENTS];
  logic unload_valid;
  logic [LANE_W-1:0] unload_lane;
  logic [TAG_W-1:0] unload_tag;
  logic signed [COHERENT_W-1:0] unload_i;
  logic signed [COHERENT_W-1:0] unload_q;
  logic bank_done;
  logic bank_done_index;
  logic final_valid;
  logic [LANE_W-1:0] final_lane;
  logic [NONCOHERENT_W-1:0] final_sum;
  logic scan_read;
  logic scan_bank;
  logic [LANE_W-1:0] scan_lane;
  logic peaks_read;
  logic peaks_bank;
  logic [LANE_W-1:0] peaks_lane;
  logic cell_read;
  logic cell_bank;
  logic [LANE_W-1:0] cell_lane;
  logic [NONCOHERENT_W-1:0] scan_data;
  logic scan_busy;
  logic [BIN_W-1:0] scan_bin;
  logic scan_new_bin;
  logic [LANE_W:0] scan_cells;
  logic [RATE_W-1:0] scan_rate;
  logic peaks_clear;
  logic peaks_sort;
  logic [PHASE_SAMPLES_W-1:0] first_phase;
  logic [CHIP_W-1:0] first_chip;
  peak_t [NUM_PEAKS-1:0] peaks;
  logic [NOISE_W-1:0] noise_sum;
  logic [CELL_COUNT_W-1:0] cell_count;

  // Shared multiplier, the sequencer's in bin setup and the post-passes' after the sort
  logic sequencer_mul_start;
  logic signed [RATE_W-1:0] sequencer_mul_a;
  logic [31:0] sequencer_mul_b;
  logic post_mul_start;
  logic signed [RATE_W-1:0] post_mul_a;
  logic [31:0] post_mul_b;
  logic mul_idle;
  logic mul_done;
  logic signed [MUL_PRODUCT_W-1:0] mul_product;

  // Record and handoff
  logic record_issue;
  logic truncated;
  logic gap_flag;
  logic [PASS_COUNT_W-1:0] pass_count;
  logic [CYCLE_COUNT_W-1:0] cycle_count;
  logic post_start;
  logic post_done;
  logic post_active;
  logic post_refine;
  logic post_run;
  lane_split_t post_split;
  logic post_carrier_write;
  logic post_carrier_all;
  logic [SEGMENT_W-1:0] post_carrier_segment;
  logic [FREQ_W-1:0] post_carrier_word;
  logic [FREQ_W-1:0] carrier_lower;
  logic [FREQ_W-1:0] carrier_upper;
  logic [CHIP_W-1:0] post_chip[NUM_STREAMS];
  logic [CODE_FRAC_W-1:0] post_frac[NUM_STREAMS];
  logic [RATE_W-1:0] post_rate[NUM_STREAMS];
  logic [PHASE_SAMPLES_W-1:0] post_preload_count;
  logic [PHASE_SAMPLES_W-1:0] resolved_phase[NUM_PEAKS];
  logic [OFFSET_W-1:0] offset[NUM_PEAKS];
  logic [CODE_REFINE_W-1:0] code_refine[NUM_PEAKS];
  logic handoff_write;
  logic [1:0] handoff_peak;
  logic [CHIP_W-1:0] handoff_chip;
  logic [CODE_FRAC_W-1:0] handoff_frac;
  logic [FREQ_W-1:0] handoff_doppler;

  ppy_search_command #(
      .NUM_LANES(NUM_LANES)
  ) u_command (
      .clk                  (core_clk),
      .rst_n                (core_rst_n),
      .host_search_cmd_valid(host_search_cmd_valid),
      .search_host_cmd_ready(search_host_cmd_ready),
      .host_search_cmd      (host_search_cmd),
      .search_host_ack_valid(search_host_ack_valid),
      .host_search_ack_ready(host_search_ack_ready),
      .search_host_ack      (search_host_ack),
      .abort_now            (abort_now),
      .sequencer_idle       (sequencer_idle),
      .job_start            (job_start),
      .job_head             (job_head),
      .sequencer_ack        (sequencer_ack),
      .sequencer_ack_status (sequencer_ack_status),
      .job_cmd_id           (job.fields.cmd_id),
      .job_tag              (job.fields.tag),
      .sequencer_ack_wait   (sequencer_ack_wait),
      .queue_count          (queue_count),
      .ack_count            (ack_count)
  );

  ppy_search_sequencer #(
      .NUM_LANES(NUM_LANES),
      .TAG_W    (TAG_W)
  ) u_sequencer (
      .clk                  (core_clk),
      .rst_n                (core_rst_n),
      .abort_now            (abort_now),
      .job_start            (job_start),
      .job_head             (job_head),
      .job                  (job),
      .idle                 (sequencer_idle),
      .sequencer_ack        (sequencer_ack),
      .sequencer_ack_status (sequencer_ack_status),
      .sequencer_ack_wait   (sequencer_ack_wait),
      .capture_start        (search_ingress_capture_start),
      .capture_abort        (search_ingress_capture_abort),
      .capture_done         (ingress_search_capture_done),
      .capture_aborted      (ingress_search_capture_aborted),
      .gap                  (ingress_search_gap),
      .snapshot_valid       (search_host_snapshot_valid),
      .snapshot_decimation  (snapshot_decimation),
      .snapshot_samples     (snapshot_samples),
      .capturing            (snapshot_capturing),
      .snapshot_invalidate  (snapshot_invalidate),
      .snapshot_commit      (snapshot_commit),
      .read                 (snapshot_read),
      .read_sample          (snapshot_read_sample),
      .replay_valid         (replay_valid),
      .replay_pass_first    (replay_pass_first),
      .replay_interval_first(replay_interval_first),
      .replay_interval_last (replay_interval_last),
      .replay_tag           (replay_tag),
      .replay_carrier       (replay_carrier),
      .sideband_carrier     (sideband_carrier),
      .preload_fresh        (preload_fresh),
      .preload_copy         (preload_copy),
      .preload_rate         (preload_rate),
      .preload_count        (preload_count),
      .replica_swap         (replica_swap),
      .preload_done         (preload_done),
      .kill                 (kill),
      .lanes_enable         (lanes_enable),
      .unload_valid         (unload_valid),
      .bank_done            (bank_done),
      .bank_done_index      (bank_done_index),
      .scan_busy            (scan_busy),
      .scan_bin             (scan_bin),
      .scan_new_bin         (scan_new_bin),
      .scan_cells           (scan_cells),
      .scan_rate            (scan_rate),
      .peaks_clear          (peaks_clear),
      .peaks_sort           (peaks_sort),
      .first_phase          (first_phase),
      .record_issue         (record_issue),
      .record_busy          (search_host_record_valid),
      .truncated            (truncated),
      .gap_flag             (gap_flag),
      .pass_count           (pass_count),
      .cycle_count          (cycle_count),
      .mul_start            (sequencer_mul_start),
      .mul_a                (sequencer_mul_a),
      .mul_b                (sequencer_mul_b),
      .mul_idle             (mul_idle),
      .mul_done             (mul_done),
      .mul_product          (mul_product),
      .post_start           (post_start),
      .post_run             (post_run),
      .post_done            (post_done)
  );

  ppy_search_post #(
      .NUM_LANES(NUM_LANES)
  ) u_post (
      .clk            (core_clk),
      .rst_n          (core_rst_n),
      .abort          (kill),
      .start          (post_start),
      .done           (post_done),
      .job            (job),
      .peaks          (peaks),
      .mul_start      (post_mul_start),
      .mul_a          (post_mul_a),
      .mul_b          (post_mul_b),
      .mul_idle       (mul_idle),
      .mul_done       (mul_done),
      .mul_product    (mul_product),
      .active         (post_active),
      .refine         (post_refine),
      .run_pass       (post_run),
      .bank_done      (bank_done),
      .bank_done_index(bank_done_index),
      .split          (post_split),
      .carrier_write  (post_carrier_write),
      .carrier_all    (post_carrier_all),
      .carrier_segment(post_carrier_segment),
      .carrier_word   (post_carrier_word),
      .stream_chip    (post_chip),
      .stream_frac    (post_frac),
      .stream_rate    (post_rate),
      .preload_count  (post_preload_count),
      .final_valid    (final_valid),
      .final_lane     (final_lane),
      .final_sum      (final_sum),
      .cell_read      (cell_read),
      .cell_bank      (cell_bank),
      .cell_lane      (cell_lane),
      .cell_data      (scan_data),
      .resolved_phase (resolved_phase),
      .offset         (offset),
      .code_refine    (code_refine),
      .handoff_write  (handoff_write),
      .handoff_peak   (handoff_peak),
      .handoff_chip   (handoff_chip),
      .handoff_frac   (handoff_frac),
      .handoff_doppler(handoff_doppler)
  );

  ppy_search_multiplier #(
      .A_W      (RATE_W),
      .PRODUCT_W(MUL_PRODUCT_W)
  ) u_multiplier (
      .clk    (core_clk),
      .rst_n  (core_rst_n),
      .start  (post_active ? post_mul_start : sequencer_mul_start),
      .a      (post_active ? post_mul_a : sequencer_mul_a),
      .b      (post_active ? post_mul_b : sequencer_mul_b),
      .idle   (mul_idle),
      .done   (mul_done),
      .product(mul_product)
  );

  // Main-pass start chip, the window start reduced modulo the folded phases
  assign first_chip = CHIP_W'(first_phase >> job.fields.spc_log);

  assign search_ingress_capture_cfg = '{
          threshold: host_search_threshold,
          if_word: job.fields.desc.if_word,
          decimation: job.decimation,
          samples: job.snap_samples
      };

  ppy_search_snapshot u_snapshot (
      .clk                (core_clk),
      .rst_n              (core_rst_n),
      .capturing          (snapshot_capturing),
      .capture_started    (ingress_search_capture_started),
      .capture_s0         (ingress_search_capture_s0),
      .snap_valid         (ingress_search_snap_valid),
      .snap_data          (ingress_search_snap_data),
      .invalidate         (snapshot_invalidate),
      .commit             (snapshot_commit),
      .commit_decimation  (job.decimation),
      .commit_samples     (job.snap_samples),
      .snapshot_valid     (search_host_snapshot_valid),
      .snapshot_decimation(snapshot_decimation),
      .snapshot_samples   (snapshot_samples),
      .snapshot_s0        (snapshot_s0),
      .read               (snapshot_read),
      .read_sample        (snapshot_read_sample),
      .replay_i           (replay_i),
      .replay_q           (replay_q)
  );

  ppy_search_replica u_replica (
      .clk                        (core_clk),
      .rst_n                      (core_rst_n),
      .flush                      (kill),
      .restart                    (peaks_clear),
      .code_slot                  (job.fields.code_slot),
      .code_len                   (job.fields.code_len),
      .fold_log                   (job.fields.fold_log),
      .main_frac                  (main_start_frac(job.fields.spc_log)),
      .boc                        (job.fields.desc.modulation != MOD_BPSK && !job.fields.sideband),
      .post                       (post_active),
      .post_boc                   (job.fields.desc.modulation != MOD_BPSK),
      .post_refine                (post_refine),
      .preload_fresh              (preload_fresh),
      .preload_copy               (preload_copy),
      .preload_chip               (first_chip),
      .preload_rate               (preload_rate),
      .preload_count              (post_active ? post_preload_count : preload_count),
      .post_chip                  (post_chip),
      .post_frac                  (post_frac),
      .post_rate                  (post_rate),
      .shadow_shift               (shadow_shift),
      .shadow_value               (shadow_value),
      .preload_done               (preload_done),
      .swap                       (replica_swap),
      .advance                    (replay_valid),
      .running_ready              (running_ready),
      .running_value              (running_value),
      .search_code_read_valid     (search_code_read_valid),
      .code_search_read_ready     (code_search_read_ready),
      .search_code_read_addr      (search_code_read_addr),
      .code_search_read_data_valid(code_search_read_data_valid),
      .code_search_read_data      (code_search_read_data)
  );

  // Segment carriers, registered because the carrier is first added one
  // sample after the pass opens. The post-passes write them one segment a
  // clock, or all at once, and they hold in between.
  assign carrier_lower = job.fields.sideband ? replay_carrier + sideband_carrier : replay_carrier;
  assign carrier_upper = job.fields.sideband ? replay_carrier - sideband_carrier : replay_carrier;

  always_ff @(posedge core_clk) begin
    for (int segment = 0; segment < NUM_SEGMENTS; segment++) begin
      if (!post_active) begin
        segment_carrier[segment] <= (segment >= NUM_SEGMENTS / 2) ? carrier_upper : carrier_lower;
      end else if (post_carrier_write &&
                   (post_carrier_all || post_carrier_segment == SEGMENT_W'(segment))) begin
        segment_carrier[segment] <= post_carrier_word;
      end
    end
  end

  assign lane_split = post_active ? post_split : '{
          chain_log: job.fields.sideband ? 3'd3 : 3'd4,
          stream_log: 3'd4
      };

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
      .clk            (lanes_clk),
      .rst_n          (core_rst_n),
      .flush          (kill),
      .split          (lane_split),
      .sample_valid   (replay_valid),
      .pass_first     (replay_pass_first),
      .interval_first (replay_interval_first),
      .interval_last  (replay_interval_last),
      .interval_tag   (replay_tag),
      .sample_i       (replay_i),
      .sample_q       (replay_q),
      .segment_carrier(segment_carrier),
      .replica_top    (running_value),
      .shadow_shift   (shadow_shift),
      .shadow_value   (shadow_value),
      .unload_valid   (unload_valid),
      .unload_lane    (unload_lane),
      .unload_tag     (unload_tag),
      .unload_i       (unload_i),
      .unload_q       (unload_q)
  );

  ppy_search_power #(
      .NUM_LANES(NUM_LANES)
  ) u_power (
      .clk                  (core_clk),
      .rst_n                (core_rst_n),
      .flush                (kill),
      .power_shift          (job.power_shift),
      .unload_valid         (unload_valid),
      .unload_lane          (unload_lane),
      .unload_bank          (unload_tag[2]),
      .unload_first_interval(unload_tag[1]),
      .unload_last_interval (unload_tag[0]),
      .unload_i             (unload_i),
      .unload_q             (unload_q),
      .bank_done            (bank_done),
      .bank_done_index      (bank_done_index),
      .final_valid          (final_valid),
      .final_lane           (final_lane),
      .final_sum            (final_sum),
      .scan_read            (scan_read),
      .scan_bank            (scan_bank),
      .scan_lane            (scan_lane),
      .scan_data            (scan_data)
  );

  ppy_search_peaks #(
      .NUM_LANES(NUM_LANES)
  ) u_peaks (
      .clk          (core_clk),
      .rst_n        (core_rst_n),
      .clear        (peaks_clear || kill),
      .sideband     (job.fields.sideband),
      .spc          (3'(1 << job.fields.spc_log)),
      .folded_phases(job.folded_phases),
      .first_phase  (first_phase),
      .first_chip   (first_chip),
      .first_frac   (main_start_frac(job.fields.spc_log)),
      .code_len     (job.fields.code_len),
      .scan_start   (bank_done && !post_active),
      .scan_bank    (bank_done_index),
      .scan_bin     (scan_bin),
      .scan_new_bin (scan_new_bin),
      .scan_cells   (scan_cells),
      .scan_rate    (scan_rate),
      .scan_busy    (scan_busy),
      .read_valid   (peaks_read),
      .read_bank    (peaks_bank),
      .read_lane    (peaks_lane),
      .read_data    (scan_data),
      .sort         (peaks_sort),
      .peaks        (peaks),
      .noise_sum    (noise_sum),
      .cell_count   (cell_count)
  );

  // The sum banks are read by the peak scanner in main passes and by the code
  // refinement after the last post-pass, never both at once
  assign scan_read = peaks_read || cell_read;
  assign scan_bank = cell_read ? cell_bank : peaks_bank;
  assign scan_lane = cell_read ? cell_lane : peaks_lane;

  ppy_search_results u_results (
      .clk                     (core_clk),
      .rst_n                   (core_rst_n),
      .record_issue            (record_issue),
      .tag                     (job.fields.tag),
      .code_slot               (job.fields.code_slot),
      .code_len                (job.fields.code_len),
      .desc_index              (job.fields.desc_index),
      .s0                      (snapshot_s0),
      .truncated               (truncated),
      .gap_flag                (gap_flag),
      .peaks                   (peaks),
      .noise_sum               (noise_sum),
      .cell_count              (cell_count),
      .pass_count              (pass_count),
      .cycle_count             (cycle_count),
      .resolved_phase          (resolved_phase),
      .offset                  (offset),
      .code_refine             (code_refine),
      .handoff_write           (handoff_write),
      .handoff_peak            (handoff_peak),
      .handoff_chip            (handoff_chip),
      .handoff_frac            (handoff_frac),
      .handoff_doppler         (handoff_doppler),
      .gap                     (ingress_search_gap),
      .search_host_record_valid(search_host_record_valid),
      .host_search_record_ready(host_search_record_ready),
      .search_host_record      (search_host_record),
      .acq_done                (search_host_acq_done),
      .mgr_search_lookup_valid (mgr_search_lookup_valid),
      .mgr_search_lookup_tag   (mgr_search_lookup_tag),
      .mgr_search_lookup_peak  (mgr_search_lookup_peak),
      .search_mgr_lookup_valid (search_mgr_lookup_valid),
      .search_mgr_lookup_found (search_mgr_lookup_found),
      .search_mgr_lookup       (search_mgr_lookup)
  );

endmodule
