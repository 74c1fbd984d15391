// Channel manager unit test: random commands against correlator, loops, search and sync stand-ins
`timescale 1ns / 1ps
module tb_chan_mgr
  import ppy_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    parameter int COMMANDS = 600,
    parameter int BURST_LATCHES = 40
);

  localparam int MAX_TCOH_PRODUCT = 163_680_000;
  localparam int WATCHDOG_CLOCKS = 4_000_000;

  logic core_clk = 1'b0;
  logic core_rst_n = 1'b0;
  always #1 core_clk = ~core_clk;

  // DUT ports
  logic                         host_mgr_cmd_valid = 1'b0;
  logic                         mgr_host_cmd_ready;
  cmd_t                         host_mgr_cmd = '0;
  logic                         mgr_host_ack_valid;
  logic                         host_mgr_ack_ready = 1'b0;
  ack_t                         mgr_host_ack;
  logic                         mgr_host_record_valid;
  logic                         host_mgr_record_ready = 1'b0;
  record_t                      mgr_host_record;
  logic                         corr_mgr_slot_read = 1'b0;
  channel_t                     corr_mgr_slot_channel = '0;
  chan_slot_t                   mgr_corr_slot;
  logic                         corr_mgr_slot_busy = 1'b0;
  channel_t                     corr_mgr_slot_busy_channel = '0;
  logic                         corr_mgr_block_valid = 1'b0;
  block_index_t                 corr_mgr_block = '0;
  logic                         corr_mgr_swap_valid = 1'b0;
  swap_report_t                 corr_mgr_swap = '0;
  logic                         loops_mgr_update_valid = 1'b0;
  logic                         mgr_loops_update_ready;
  nco_update_t                  loops_mgr_update = '0;
  logic                         mgr_search_lookup_valid;
  logic         [ACQ_TAG_W-1:0] mgr_search_lookup_tag;
  logic         [          1:0] mgr_search_lookup_peak;
  logic                         search_mgr_lookup_valid = 1'b0;
  logic                         search_mgr_lookup_found = 1'b0;
  acq_handoff_t                 search_mgr_lookup = '0;
  logic                         mgr_sync_job_valid;
  logic                         sync_mgr_job_ready = 1'b0;
  sync_job_t                    mgr_sync_job;
  logic                         sync_mgr_long_busy = 1'b0;
  logic                         sync_mgr_result_valid = 1'b0;
  logic                         mgr_sync_result_ready;
  sync_result_t                 sync_mgr_result = '0;

  ppy_chan_mgr #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .core_clk                  (core_clk),
      .core_rst_n                (core_rst_n),
      .host_mgr_cmd_valid        (host_mgr_cmd_valid),
      .mgr_host_cmd_ready        (mgr_host_cmd_ready),
      .host_mgr_cmd              (host_mgr_cmd),
      .mgr_host_ack_valid        (mgr_host_ack_valid),
      .host_mgr_ack_ready        (host_mgr_ack_ready),
      .mgr_host_ack              (mgr_host_ack),
      .mgr_host_record_valid     (mgr_host_record_valid),
      .host_mgr_record_ready     (host_mgr_record_ready),
      .mgr_host_record           (mgr_host_record),
      .corr_mgr_slot_read        (corr_mgr_slot_read),
      .corr_mgr_slot_channel     (corr_mgr_slot_channel),
      .mgr_corr_slot             (mgr_corr_slot),
      .corr_mgr_slot_busy        (corr_mgr_slot_busy),
      .corr_mgr_slot_busy_channel(corr_mgr_slot_busy_channel),
      .corr_mgr_block_valid      (corr_mgr_block_valid),
      .corr_mgr_block            (corr_mgr_block),
      .corr_mgr_swap_valid       (corr_mgr_swap_valid),
      .corr_mgr_swap             (corr_mgr_swap),
      .loops_mgr_update_valid    (loops_mgr_update_valid),
      .mgr_loops_update_ready    (mgr_loops_update_ready),
      .loops_mgr_update          (loops_mgr_update),
      .mgr_search_lookup_valid   (mgr_search_lookup_valid),
      .mgr_search_lookup_tag     (mgr_search_lookup_tag),
      .mgr_search_lookup_peak    (mgr_search_lookup_peak),
      .search_mgr_lookup_valid   (search_mgr_lookup_valid),
      .search_mgr_lookup_found   (search_mgr_lookup_found),
      .search_mgr_lookup         (search_mgr_lookup),
      .mgr_sync_job_valid        (mgr_sync_job_valid),
      .sync_mgr_job_ready        (sync_mgr_job_ready),
      .mgr_sync_job              (mgr_sync_job),
      .sync_mgr_long_busy        (sync_mgr_long_busy),
      .sync_mgr_result_valid     (sync_mgr_result_valid),
      .mgr_sync_result_ready     (mgr_sync_result_ready),
      .sync_mgr_result           (sync_mgr_result)
  );

  bit trace = $test$plusargs("trace");

  // What the run reached
  int status_count[ack_status_e];
  int starts_seen = 0;
  int retasks_seen = 0;
  int latches_seen = 0;
  int swaps_seen = 0;
  int late_starts = 0;
  int rate_limit_hits[3];
  int lookups_seen = 0;
  int from_acq_starts = 0;
  int sync_restarts = 0;
  int sync_jobs_seen = 0;
  int sync_cancels_seen = 0;
  int sync_wipes = 0;
  int sync_wipe_swaps = 0;
  int sync_results_sent = 0;

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // Model of every channel
  typedef enum int {
    M_IDLE,
    M_TRACKING,
    M_SYNCING
  } model_state_e;

  typedef enum int {
    P_NONE,
    P_RESTART,
    P_JOB,
    P_RUN,
    P_RESULT,
    P_WIPE
  } model_phase_e;

  typedef struct {
    model_state_e   state;
    chan_settings_t active;
    int             spc;
    bit             shadow_pending;
    int             shadow_version;
    bit             shadow_at_sec;
    chan_settings_t shadow;
    int             generation;
    int             task_id;
    logic [31:0]    carrier_freq;
    logic [31:0]    code_rate;
    bit             init_pending;
    longint         init_block;
    int             init_chip;
    logic [31:0]    init_frac;
    int             init_mask;
    bit             latch_armed;
    bit             latch_uncertain;
    longint         latch_block;
    int             init_generation;
    model_phase_e   phase;
    bit             shadow_restart;
    int             sync_k;
    bit             sync_long;
    loop_cfg_t      followon;
    int             advance;
    bit             polarity;
    int             free_reads;
  } model_channel_t;

  // Sync job the manager owes a channel after its restart swap
  typedef struct {
    bit        due;
    bit        optional;
    sync_job_t job;
  } job_expect_t;

  // Search result table of the stand-in and the lookups it answered
  typedef struct {
    bit           valid;
    logic [15:0]  tag;
    logic [3:0]   peak_valid;
    acq_handoff_t handoff[4];
  } acq_entry_t;

  typedef struct {
    logic [15:0]  tag;
    logic [1:0]   peak;
    bit           found;
    acq_handoff_t handoff;
  } lookup_t;

  acq_entry_t  acq_table          [           4];
  lookup_t     lookup_log         [           $];
  job_expect_t job_expected       [NUM_CHANNELS];
  longint      job_due_block      [NUM_CHANNELS];
  int          cancel_expected    [NUM_CHANNELS];
  int          model_result_drops;
  int          dut_result_drops;

  // TRK accepted, start block not yet read
  typedef struct {
    bit             was_running;
    longint         block;
    chan_settings_t settings;
    int             spc;
    logic [31:0]    carrier;
    logic [31:0]    rate;
    int             chip;
    logic [31:0]    frac;
    int             mask;
    int             generation;
    int             task_id;
  } start_t;

  start_t starts[NUM_CHANNELS][$];

  typedef struct {
    int     channel;
    int     generation;
    longint epoch;
    int     version;
    bit     at_sec;
  } swap_entry_queue_t;

  model_channel_t model[NUM_CHANNELS];
  longint last_read_block[NUM_CHANNELS];
  longint model_block;
  bit blocks_announced;

  // LATCH commands still owed a capture, per channel: the latch block the
  // command named and the block in progress when it was pushed
  typedef struct {
    longint latch_block;
    longint push_block;
    int     id;
  } latch_request_t;

  latch_request_t latch_requests[NUM_CHANNELS][$];
  longint last_capture_block[NUM_CHANNELS];
  longint last_capture_time[NUM_CHANNELS];
  int latch_captures = 0;
  int latches_before_block0 = 0;
  int latch_left = 0;
  int model_drops;
  bit latch_in_flight;
  swap_entry_queue_t swap_expected[$];

  function automatic void model_reset();
    foreach (model[c]) begin
      model[c].state = M_IDLE;
      model[c].active = '0;
      model[c].spc = 0;
      model[c].shadow_pending = 0;
      model[c].shadow_version = 0;
      model[c].shadow_at_sec = 0;
      model[c].shadow = '0;
      model[c].generation = 0;
      model[c].task_id = 0;
      model[c].carrier_freq = '0;
      model[c].code_rate = '0;
      model[c].init_pending = 0;
      model[c].latch_armed = 0;
      model[c].latch_uncertain = 0;
      model[c].init_generation = 0;
      model[c].phase = P_NONE;
      model[c].shadow_restart = 0;
      model[c].free_reads = 0;
      job_expected[c] = '{default: '0};
      cancel_expected[c] = 0;
      latch_requests[c].delete();
      last_capture_block[c] = -1;
      last_capture_time[c]  = 0;
      starts[c].delete();
      last_read_block[c] = -1;
    end
    model_result_drops = 0;
    dut_result_drops = 0;
    blocks_announced = 0;
    model_block = 0;
    model_drops = 0;
    latch_in_flight = 0;
    swap_expected.delete();
  endfunction

  // What a TRK starts from, given explicitly or looked up from an ACQ result
  typedef struct {
    int          len;
    int          slot;
    int          chip;
    logic [31:0] frac;
    logic [31:0] doppler;
    logic [31:0] ref_time;
  } trk_source_t;

  function automatic trk_source_t explicit_source(input cmd_t cmd);
    trk_source_t source;
    source.len = int'(cmd.args[1][13:0]);
    source.slot = int'(cmd.args[0][23:16]);
    source.chip = int'(cmd.args[2][31:18]);
    source.frac = {cmd.args[2][17:0], 14'd0};
    source.doppler = cmd.args[3];
    source.ref_time = cmd.args[4];
    return source;
  endfunction

  function automatic trk_source_t handoff_source(input acq_handoff_t handoff);
    trk_source_t source;
    source.len = int'(handoff.code_len);
    source.slot = int'(handoff.code_slot);
    source.chip = int'(handoff.chip);
    source.frac = handoff.frac;
    source.doppler = handoff.doppler;
    source.ref_time = handoff.ref_time[31:0];
    return source;
  endfunction

  // Independent TRK arithmetic, with wide integers and the % operator
  function automatic void trk_math(
      input cmd_t cmd, input trk_source_t source, input longint start_block,
      output logic [31:0] carrier, output logic [31:0] rate, output bit rate_bad,
      output bit ref_bad, output int chip, output logic [31:0] frac, output int mask);
    longint signed doppler;
    longint ratio;
    logic signed [127:0] product;
    logic [31:0] delta;
    logic [127:0] state;
    longint len;
    longint rate_exact;
    doppler = longint'($signed(source.doppler));
    ratio = longint'(cmd.desc.carrier_ratio);
    product = 128'(doppler) * 128'(ratio);
    len = longint'(source.len);
    carrier = cmd.desc.if_word + source.doppler;
    // The rate is checked without wrapping, against 2^31 - 1 and len x 2^22
    rate_exact = longint'(cmd.desc.chip_rate_word) + longint'(product >>> 32);
    rate = 32'(rate_exact);
    rate_bad = (rate_exact < 1) || (rate_exact > 64'h7fff_ffff) || (rate_exact > len * (64'd1 << 22));
    delta = 32'(start_block * 1024) - source.ref_time;
    ref_bad = delta >= 32'h8000_0000;
    state = (128'(source.chip) << 32) + 128'(source.frac) + 128'(rate) * 128'(delta);
    frac = state[31:0];
    chip = int'((state >> 32) % 128'(len));
    mask = chip % 33;
  endfunction

  function automatic longint tcoh_samples(input int tcoh, input int len, input int spc);
    return longint'(tcoh) * len * spc;
  endfunction

  // A BOC(1,1) or TMBOC descriptor needs 3 x d1 below its samples per chip
  function automatic bit boc_spacing_bad(input modulation_e modulation, input int spc,
                                         input int early_spacing);
    return ((modulation inside {MOD_BOC11, MOD_TMBOC}) && (3 * early_spacing >= spc))
        || ((modulation == MOD_TMBOC) && (12 * early_spacing >= spc));
  endfunction

  function automatic bit tcoh_bad(input int tcoh, input int len, input int spc);
    return (tcoh == 0) || (tcoh_samples(tcoh, len, spc) > MAX_TCOH_SAMPLES);
  endfunction

  function automatic bit bandwidth_bad(input logic [31:0] arg5, input int len, input int spc);
    longint samples = tcoh_samples(int'(arg5[7:0]), len, spc);
    return (longint'(arg5[15:8]) * samples > MAX_TCOH_PRODUCT)
        || (longint'(arg5[23:16]) * samples > MAX_TCOH_PRODUCT)
        || (longint'(arg5[31:24]) * samples > MAX_TCOH_PRODUCT);
  endfunction

  function automatic loop_cfg_t loop_of(input logic [31:0] arg5, input int len, input int spc);
    loop_cfg_t loop;
    loop.tcoh_samples = TCOH_SAMPLES_W'(tcoh_samples(int'(arg5[7:0]), len, spc));
    loop.tcoh_periods = arg5[7:0];
    loop.pll_bw = arg5[15:8];
    loop.fll_bw = arg5[23:16];
    loop.dll_bw = arg5[31:24];
    return loop;
  endfunction

  // STOP or TRK ends a sync in any step and owes the sync unit a cancel. A
  // start job not yet seen may still come out ahead of it.
  function automatic void end_sync(input int c);
    if (model[c].phase != P_NONE) cancel_expected[c]++;
    if (job_expected[c].due) job_expected[c].optional = 1;
    model[c].phase = P_NONE;
  endfunction

  // Expected acknowledgment for a command, applied to the model as it is checked
  longint block_at_push;
  bit started_at_push;
  longint push_time;
  logic [2:0] long_busy_history;

  task automatic model_ack(input cmd_t cmd, input ack_t ack);
    int c = int'(cmd.args[0][5:0]);
    bit in_range = c < NUM_CHANNELS;
    ack_status_e status;
    string what = $sformatf("ack of cmd %0d opcode %0h ch %0d", cmd.cmd_id, cmd.opcode, c);

    if (trace)
      $display(
          "%0t ack %s status %s gen %0d start %0d block %0d",
          $time,
          what,
          ack.status.name(),
          ack.generation,
          ack.start_block,
          model_block
      );
    check(ack.cmd_id == cmd.cmd_id && ack.opcode == cmd.opcode, {what, ": id"});
    // Only an accepted TRK reports a start block, and no command here has a detail
    check(ack.detail == '0, {what, ": detail"});
    if (!(cmd.opcode == OP_TRK && ack.status == ACK_OK))
      check(ack.start_block == '0, {what, ": start block"});
    status_count[ack.status]++;
    case (cmd.opcode)
      OP_TRK: begin
        bit from_acq = cmd.args[0][11];
        lookup_t lookup = '{default: '0};
        trk_source_t source = explicit_source(cmd);
        int len, slot, chip_ref;
        int spc = int'(cmd.desc.samples_per_chip);
        logic [31:0] carrier, rate, frac;
        bit rate_bad, ref_bad;
        int chip, mask;
        // A TRK from an ACQ result asks the search exactly once, before any check
        if (from_acq && in_range) begin
          if (lookup_log.size() == 0) begin
            check(0, {what, ": no result table lookup"});
          end else begin
            lookup = lookup_log.pop_front();
            check(lookup.tag == cmd.args[2][15:0] && lookup.peak == cmd.args[2][17:16], $sformatf(
                  "%s: lookup of tag %0d peak %0d, command names %0d peak %0d",
                  what,
                  lookup.tag,
                  lookup.peak,
                  cmd.args[2][15:0],
                  cmd.args[2][17:16]
                  ));
          end
          source = handoff_source(lookup.handoff);
        end
        len = source.len;
        slot = source.slot;
        chip_ref = source.chip;
        if (!in_range) status = ACK_BAD_CHANNEL;
        else if (spc == 0) status = ACK_BAD_DESCRIPTOR;
        else if (from_acq && !lookup.found) status = ACK_TAG_NOT_FOUND;
        else if (from_acq && lookup.handoff.desc_index != cmd.args[0][10:8])
          status = ACK_BAD_DESCRIPTOR;
        else if (len == 0 || slot * 2048 + len > 524288 || chip_ref >= len) status = ACK_BAD_CODE;
        else if (cmd.args[1][20:16] > cmd.args[1][28:24]) status = ACK_BAD_SPACING;
        else if (boc_spacing_bad(cmd.desc.modulation, spc, int'(cmd.args[1][20:16])))
          status = ACK_BAD_SPACING;
        else if (tcoh_bad(int'(cmd.args[5][7:0]), len, spc)) status = ACK_BAD_TCOH;
        else if (bandwidth_bad(cmd.args[5], len, spc)) status = ACK_BAD_BANDWIDTH;
        else begin
          // The start block is chosen by the DUT, two after one of the blocks seen while it
          // ran. A rejected TRK reports no start block, so its status must hold for them all.
          longint start_block = (ack.status == ACK_OK) ? longint'(ack.start_block)
              : block_at_push + 2;
          check(
              (ack.status != ACK_OK) || (start_block >= block_at_push + 2 &&
                start_block <= model_block + 2),
              $sformatf(
              "%s: start block %0d outside %0d..%0d",
              what,
              ack.start_block,
              block_at_push + 2,
              model_block + 2
              ));
          trk_math(cmd, source, start_block, carrier, rate, rate_bad, ref_bad, chip, frac, mask);
          for (int k = 0; k < 3; k++) begin
            if (cmd.args[3] == '0 && cmd.desc.chip_rate_word == 32'((longint'(len) << 22) + k - 1))
              rate_limit_hits[k]++;
          end
          if (rate_bad) status = ACK_BAD_RATE;
          else if (ref_bad) status = ACK_BAD_REF_TIME;
          else status = ACK_OK;
          if (ack.status != ACK_OK && status == ACK_OK && model_block != block_at_push) begin
            // Another candidate start block may give the reference-time failure
            trk_math(cmd, source, model_block + 2, carrier, rate, rate_bad, ref_bad, chip, frac,
                     mask);
            if (ref_bad && !rate_bad) status = ACK_BAD_REF_TIME;
          end
          if (ack.status != ACK_OK)
            check(ack.start_block == '0, {what, ": start block of a reject"});
          if (status == ACK_OK) begin
            start_t start;
            start.block = longint'(ack.start_block);
            if (start.block > block_at_push + 2) late_starts++;
            start.task_id = (latest_task(c) + 1) % 256;
            // A start not yet reached by a later TRK's start block never runs
            while (starts[c].size() != 0 && starts[c][$].block >= start.block)
            void'(starts[c].pop_back());
            start.was_running = (model[c].state != M_IDLE) || (starts[c].size() != 0);
            start.settings = '0;
            start.settings.carrier_ratio = cmd.desc.carrier_ratio;
            start.settings.very_early_spacing = cmd.args[1][28:24];
            start.settings.early_spacing = cmd.args[1][20:16];
            start.settings.loop = loop_of(cmd.args[5], len, spc);
            start.settings.code.modulation = cmd.desc.modulation;
            start.settings.code.code_len = CHIP_W'(len);
            start.settings.code.code_slot = CODE_SLOT_W'(slot);
            start.spc = spc;
            if (from_acq) from_acq_starts++;
            start.carrier = carrier;
            start.rate = rate;
            start.chip = chip;
            start.frac = frac;
            start.mask = mask;
            model[c].generation = (model[c].generation + 1) % 65536;
            start.generation = model[c].generation;
            // A running channel already read for the block before its start switches now
            if (!start.was_running || (model_block + 1 == start.block
                                       && last_read_block[c] == model_block))
              model[c].task_id = start.task_id;
            model[c].shadow_pending = 0;
            model[c].shadow_restart = 0;
            end_sync(c);
            if (model[c].state == M_SYNCING) model[c].state = M_TRACKING;
            starts[c].push_back(start);
          end
        end
        check(ack.status == status, $sformatf(
              "%s: status %s expected %s", what, ack.status.name(), status.name()));
        if (in_range) begin
          int expected_generation;
          // A descriptor reject was executed by no channel and carries generation 0
          expected_generation = (status == ACK_BAD_DESCRIPTOR) ? 0 : model[c].generation;
          check(ack.generation == GEN_W'(expected_generation), $sformatf(
                "%s: generation %0d expected %0d", what, ack.generation, expected_generation));
          check(ack.channel == CHAN_W'(c), {what, ": channel"});
        end
      end

      OP_RECFG: begin
        bit running;
        int len, spc;
        chan_settings_t base;
        if (in_range) begin
          running = (model[c].state != M_IDLE) || (starts[c].size() != 0);
          base = (starts[c].size() != 0) ? starts[c][$].settings : model[c].active;
          spc = (starts[c].size() != 0) ? starts[c][$].spc : model[c].spc;
          len = int'(base.code.code_len);
        end
        if (!in_range) status = ACK_BAD_CHANNEL;
        else if (!running) status = ACK_BAD_STATE;
        else if (cmd.args[1][20:16] > cmd.args[1][28:24]) status = ACK_BAD_SPACING;
        else if (boc_spacing_bad(base.code.modulation, spc, int'(cmd.args[1][20:16])))
          status = ACK_BAD_SPACING;
        else if (tcoh_bad(int'(cmd.args[5][7:0]), len, spc)) status = ACK_BAD_TCOH;
        else if (bandwidth_bad(cmd.args[5], len, spc)) status = ACK_BAD_BANDWIDTH;
        else if (model[c].phase != P_NONE && cmd.args[5][7:0] != base.loop.tcoh_periods)
          status = ACK_SYNC_TCOH;
        else if (cmd.args[0][8] && !base.code.sec_wipe) status = ACK_NOT_WIPED;
        else if (model[c].phase inside {P_RESTART, P_RESULT, P_WIPE}) status = ACK_BUSY;
        else if (model[c].shadow_pending) status = ACK_OK_REPLACED;
        else status = ACK_OK;
        check(ack.status == status, $sformatf(
              "%s: status %s expected %s", what, ack.status.name(), status.name()));
        if (status == ACK_OK || status == ACK_OK_REPLACED) begin
          model[c].shadow_pending = 1;
          model[c].shadow_version = (model[c].shadow_version + 1) % 16;
          model[c].shadow_at_sec = cmd.args[0][8];
          model[c].shadow = base;
          model[c].shadow.very_early_spacing = cmd.args[1][28:24];
          model[c].shadow.early_spacing = cmd.args[1][20:16];
          model[c].shadow.loop = loop_of(cmd.args[5], len, spc);

        end
        if (in_range) begin
          check(ack.generation == GEN_W'(model[c].generation), {what, ": generation"});
        end
      end

      OP_STOP: begin
        if (!in_range) status = ACK_BAD_CHANNEL;
        else if (model[c].state == M_IDLE && starts[c].size() == 0) status = ACK_BAD_STATE;
        else status = ACK_OK;
        check(ack.status == status, $sformatf(
              "%s: status %s expected %s", what, ack.status.name(), status.name()));
        if (status == ACK_OK) begin
          model[c].task_id = (latest_task(c) + 1) % 256;
          starts[c].delete();
          model[c].state = M_IDLE;
          model[c].generation = (model[c].generation + 1) % 65536;
          model[c].shadow_pending = 0;
          model[c].shadow_restart = 0;
          model[c].init_pending = 0;
          model[c].latch_armed = 0;
          latch_requests[c].delete();
          end_sync(c);
        end
        if (in_range) begin
          check(ack.generation == GEN_W'(model[c].generation), {what, ": generation"});
        end
      end

      OP_LATCH: begin
        logic [63:0] mask = {cmd.args[1], cmd.args[0]};
        // The acknowledgment carries no latch block, so the block the
        // executor picked is read from it and checked against the rule
        longint latch_block = longint'(dut.u_exec.latch_block);
        // Block 0 is the next one to start until the correlator announces it
        longint earliest = started_at_push ? block_at_push + 1 : 0;
        check(ack.status == ACK_OK, {what, ": status"});
        check(ack.start_block == '0 && ack.detail == '0, {what, ": start block and detail"});
        check(latch_block >= earliest && latch_block <= model_block + 1, $sformatf(
              "%s: latch block %0d outside %0d..%0d", what, latch_block, earliest, model_block + 1
              ));
        if (!blocks_announced) begin
          check(latch_block == 0, $sformatf(
                "%s: latch block %0d before block 0 started", what, latch_block));
          latches_before_block0++;
        end
        for (int k = 0; k < NUM_CHANNELS; k++) begin
          bit running = (model[k].state != M_IDLE)
              || (starts[k].size() != 0 && starts[k][0].block <= latch_block);
          if (mask[k] && running && last_read_block[k] < latch_block) begin
            // A latch still waiting for its block stays as it is. When a read
            // has captured one since the push, the manager may have met the
            // command before or after that read, and both outcomes are legal.
            if (model[k].latch_armed) begin
              latch_left++;
            end else begin
              model[k].latch_armed = 1;
              model[k].latch_block = latch_block;
              model[k].latch_uncertain = last_capture_time[k] > push_time;
            end
          end
          // Every running channel in the mask owes the command one capture, at
          // its latch block or at an earlier one that was still waiting
          if (mask[k] && running) begin
            if (last_capture_time[k] > push_time && last_capture_block[k] >= block_at_push
                && last_capture_block[k] <= latch_block)
              ;
            else latch_requests[k].push_back('{latch_block, block_at_push, int'(cmd.cmd_id)});
          end
        end
        latch_in_flight = 0;
      end

      OP_SYNC: begin
        bit tracking;
        int len, spc, sec_len, sec_slot, k_periods;
        chan_settings_t base;
        ack_status_e busy_status[2];
        if (in_range) begin
          tracking = (model[c].state != M_IDLE || starts[c].size() != 0)
              && model[c].phase == P_NONE;
          base = (starts[c].size() != 0) ? starts[c][$].settings : model[c].active;
          spc = (starts[c].size() != 0) ? starts[c][$].spc : model[c].spc;
          len = int'(base.code.code_len);
        end
        sec_slot  = int'(cmd.args[1][9:0]);
        sec_len   = int'(cmd.args[1][26:16]);
        k_periods = int'(cmd.args[1][30:28]);
        if (!in_range) status = ACK_BAD_CHANNEL;
        else if (!tracking) status = ACK_BAD_STATE;
        else if (base.loop.tcoh_periods != 1) status = ACK_SYNC_TCOH;
        else if (sec_len < 2 || sec_len > 1800 || sec_slot * 128 + sec_len > 98304)
          status = ACK_BAD_CODE;
        else if (k_periods == 0) status = ACK_BAD_CODE;
        else if (tcoh_bad(int'(cmd.args[5][7:0]), len, spc)) status = ACK_BAD_TCOH;
        else if (bandwidth_bad(cmd.args[5], len, spc)) status = ACK_BAD_BANDWIDTH;
        else if (model[c].shadow_pending) status = ACK_BUSY;
        else status = ACK_OK;
        // The spare-region test samples the sync unit's busy flag in the clock
        // of the decision, one of the two around the acknowledgment
        if (status == ACK_OK && sec_len > 128) begin
          bit claimed = 0;
          for (int n = 0; n < NUM_CHANNELS; n++)
          if (model[n].sync_long && model[n].phase inside {P_RESTART, P_JOB, P_RUN}) claimed = 1;
          if (claimed || (long_busy_history == 3'b111)) status = ACK_BUSY;
          else if (long_busy_history != 3'b000 && ack.status == ACK_BUSY) status = ACK_BUSY;
        end
        check(ack.status == status, $sformatf(
              "%s: status %s expected %s", what, ack.status.name(), status.name()));
        if (status == ACK_OK) begin
          // A channel still waiting for its start block turns syncing when it starts
          if (starts[c].size() == 0) model[c].state = M_SYNCING;
          model[c].phase = P_RESTART;
          model[c].shadow_pending = 1;
          model[c].shadow_restart = 1;
          model[c].shadow_at_sec = 0;
          model[c].shadow = base;
          model[c].shadow.code.sec_len = SEC_LEN_W'(sec_len);
          model[c].shadow.code.sec_slot = SEC_SLOT_W'(sec_slot);
          model[c].shadow.code.sec_wipe = 0;
          model[c].shadow.code.sec_polarity = 0;
          model[c].sync_k = k_periods;
          model[c].sync_long = sec_len > 128;
          model[c].followon = loop_of(cmd.args[5], len, spc);
          model[c].free_reads = 0;
          sync_restarts++;
        end
        if (in_range) begin
          check(ack.generation == GEN_W'(model[c].generation), {what, ": generation"});
          check(ack.channel == CHAN_W'(c), {what, ": channel"});
        end
      end

      default: begin
        check(ack.status == ACK_BAD_OPCODE, {what, ": status"});
      end
    endcase
  endtask

  // Expected slot at a read of channel c in the model block
  bit         slot_check_due;
  int         slot_check_channel;
  chan_slot_t slot_expected;
  bit         slot_expected_enabled;
  bit         slot_expected_latch_known;
  bit         slot_expected_uncertain;

  function automatic int latest_task(input int c);
    return (starts[c].size() != 0) ? starts[c][$].task_id : model[c].task_id;
  endfunction

  task automatic model_read(input int c);
    model_channel_t m = model[c];
    chan_slot_t e = '0;
    bit enabled;

    if (starts[c].size() != 0 && model_block > starts[c][0].block) begin
      check(0, $sformatf("channel %0d missed its start block %0d", c, starts[c][0].block));
      void'(starts[c].pop_front());
    end
    if (starts[c].size() != 0 && model_block == starts[c][0].block) begin
      start_t start = starts[c].pop_front();
      m.state = (m.phase == P_NONE) ? M_TRACKING : M_SYNCING;
      m.active = start.settings;
      m.spc = start.spc;
      m.carrier_freq = start.carrier;
      m.code_rate = start.rate;
      m.init_pending = 1;
      m.init_block = start.block;
      m.init_chip = start.chip;
      m.init_frac = start.frac;
      m.init_mask = start.mask;
      m.init_generation = start.generation;
      m.task_id = start.task_id;
      starts_seen++;
      if (start.was_running) retasks_seen++;
    end
    enabled = m.state != M_IDLE;

    e.enabled = enabled;
    e.task_id = TASK_W'(m.task_id);
    e.active = m.active;
    e.carrier_freq = m.carrier_freq;
    e.code_rate = m.code_rate;
    e.shadow_pending = m.shadow_pending;
    e.shadow_version = SHADOW_VERSION_W'(m.shadow_version);
    e.shadow_at_sec_epoch = m.shadow_at_sec;
    e.shadow = m.shadow;
    e.shadow_sec_restart = m.shadow_restart;
    e.shadow_sec_advance = (m.phase == P_WIPE) ? SEC_LEN_W'(m.advance) : '0;
    e.init_pending = m.init_pending;
    e.init_block = BLOCK_INDEX_W'(m.init_block);
    e.init_generation = GEN_W'(m.init_generation);
    e.init_chip = CHIP_W'(m.init_chip);
    e.init_code_frac = m.init_frac;
    e.init_mask_index = MASK33_W'(m.init_mask);
    e.latch_pending = m.latch_armed;
    e.latch_block = BLOCK_INDEX_W'(m.latch_block);
    slot_expected = e;
    slot_expected_enabled = enabled;
    slot_expected_latch_known = !latch_in_flight;
    slot_expected_uncertain = m.latch_uncertain && m.latch_armed;
    m.latch_uncertain = 0;
    slot_check_due = 1;
    slot_check_channel = c;

    // The job must be out before the restart period's prompt, which comes at
    // the channel's next epoch, a block or more after the swap
    if (job_expected[c].due && !job_expected[c].optional && last_read_block[c] >= 0
        && job_due_block[c] < model_block && !job_port_held)
      check(0, $sformatf("channel %0d: sync job not sent a block after its restart swap", c));

    // A result with the shadow free is written as the wipe within a block
    if (m.phase == P_RESULT && !m.shadow_pending) begin
      m.free_reads++;
      if (m.free_reads >= 3) begin
        check(0, $sformatf("channel %0d: wipe not written with the shadow free", c));
        m.free_reads = 0;
      end
    end

    // After the read
    last_read_block[c] = model_block;
    if (m.init_pending && model_block >= m.init_block) m.init_pending = 0;
    if (m.latch_armed && model_block >= m.latch_block) begin
      m.latch_armed = 0;
      latches_seen++;
    end
    // A re-tasked channel switches task once it has been read for the block before its start
    if (starts[c].size() != 0 && starts[c][0].was_running && model_block + 1 == starts[c][0].block)
      m.task_id = starts[c][0].task_id;
    model[c] = m;
  endtask

  // A capture is what the correlator makes of the slot: a latch pending for
  // the block being read. It settles every request of the channel whose latch
  // block is this one or later, and a request for an earlier block was missed.
  int latch_burst_captures[NUM_CHANNELS][$];
  bit latch_burst_open;

  function automatic void latch_coverage(input int c, input chan_slot_t a);
    bit capture = a.enabled && a.latch_pending && (a.latch_block == BLOCK_INDEX_W'(model_block));
    latch_request_t kept[$];
    if (capture) begin
      latch_captures++;
      last_capture_block[c] = model_block;
      last_capture_time[c]  = longint'($time);
      if (latch_burst_open) latch_burst_captures[c].push_back(int'(model_block));
    end
    foreach (latch_requests[c][n]) begin
      if (capture && latch_requests[c][n].latch_block >= model_block) continue;
      if (latch_requests[c][n].latch_block <= model_block) begin
        check(0, $sformatf(
              "LATCH id %0d: channel %0d has no capture by block %0d (latch block %0d)",
              latch_requests[c][n].id,
              c,
              model_block,
              latch_requests[c][n].latch_block
              ));
        continue;
      end
      kept.push_back(latch_requests[c][n]);
    end
    latch_requests[c] = kept;
  endfunction

  task automatic compare_slot();
    chan_slot_t a = mgr_corr_slot;
    chan_slot_t e = slot_expected;
    string what = $sformatf("slot of channel %0d in block %0d", slot_check_channel, model_block);
    if (trace)
      $display(
          "%0t %s: enabled %0d/%0d init %0d/%0d task %0d/%0d",
          $time,
          what,
          a.enabled,
          e.enabled,
          a.init_pending,
          e.init_pending,
          a.task_id,
          e.task_id
      );
    check(a.enabled == e.enabled, {what, ": enabled"});
    latch_coverage(slot_check_channel, a);
    if (!e.enabled) return;
    check(a.task_id == e.task_id, $sformatf("%s: task %0d expected %0d", what, a.task_id, e.task_id
          ));
    check(a.active == e.active, {what, ": active settings"});
    check(a.carrier_freq == e.carrier_freq && a.code_rate == e.code_rate, {what, ": NCO words"});
    check(a.shadow_pending == e.shadow_pending, {what, ": shadow pending"});
    if (e.shadow_pending) begin
      check(
          a.shadow == e.shadow && a.shadow_version == e.shadow_version
            && a.shadow_at_sec_epoch == e.shadow_at_sec_epoch
            && a.shadow_sec_restart == e.shadow_sec_restart
            && a.shadow_sec_advance == e.shadow_sec_advance,
          $sformatf(
          "%s: shadow %p restart %0d advance %0d expected %p restart %0d advance %0d",
          what,
          a.shadow,
          a.shadow_sec_restart,
          a.shadow_sec_advance,
          e.shadow,
          e.shadow_sec_restart,
          e.shadow_sec_advance
          ));
    end

    check(a.init_pending == e.init_pending, {what, ": init pending"});
    if (e.init_pending) begin
      check(a.init_block == e.init_block && a.init_generation == e.init_generation, {
            what, ": init block and generation"});
      check(
          a.init_chip == e.init_chip && a.init_code_frac == e.init_code_frac
            && a.init_mask_index == e.init_mask_index,
          $sformatf(
          "%s: init code state %0d/%h/%0d expected %0d/%h/%0d",
          what,
          a.init_chip,
          a.init_code_frac,
          a.init_mask_index,
          e.init_chip,
          e.init_code_frac,
          e.init_mask_index
          ));
    end
    if (slot_expected_latch_known && slot_expected_uncertain) begin
      // Either the command was left behind an earlier latch or it armed its own
      check(!a.latch_pending || a.latch_block == e.latch_block, {what, ": latch block"});
      if (!a.latch_pending && model[slot_check_channel].latch_armed
          && model[slot_check_channel].latch_block == longint'(e.latch_block))
        model[slot_check_channel].latch_armed = 0;
      if (!a.latch_pending) latch_left++;
    end else if (slot_expected_latch_known) begin
      check(a.latch_pending == e.latch_pending, {what, ": latch pending"});
      if (e.latch_pending) check(a.latch_block == e.latch_block, {what, ": latch block"});
    end
  endtask

  // Monitor: model updates in clock order. Acknowledgments come in command
  // order and each is applied to the model in the clock it first shows.
  typedef struct {
    cmd_t   cmd;
    longint block;
    bit     started;
    longint time_pushed;
  } sent_t;

  sent_t sent_queue[$];
  bit    ack_seen;

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      slot_check_due = 0;
    end else begin
      long_busy_history = {long_busy_history[1:0], sync_mgr_long_busy};
      if (slot_check_due) begin
        compare_slot();
        slot_check_due = 0;
      end
      if (corr_mgr_block_valid) begin
        model_block = longint'(corr_mgr_block);
        blocks_announced = 1;
      end
      if (mgr_host_ack_valid && !ack_seen) begin
        if (sent_queue.size() == 0) begin
          check(0, "acknowledgment with no command sent");
        end else begin
          block_at_push = sent_queue[0].block;
          started_at_push = sent_queue[0].started;
          push_time = sent_queue[0].time_pushed;
          model_ack(sent_queue[0].cmd, mgr_host_ack);
        end
        ack_seen = 1;
      end
      if (mgr_host_ack_valid && host_mgr_ack_ready) begin
        ack_seen = 0;
        if (sent_queue.size() != 0) void'(sent_queue.pop_front());
      end
      if (corr_mgr_swap_valid) begin
        automatic int c = int'(corr_mgr_swap.channel);
        model[c].active = model[c].shadow;
        model[c].shadow_pending = 0;
        model[c].generation = int'(corr_mgr_swap.generation);
        swaps_seen++;
        swap_expected.push_back('{c, int'(corr_mgr_swap.generation),
                                longint'(corr_mgr_swap.epoch_time),
                                int'(corr_mgr_swap.shadow_version), model[c].shadow_at_sec});
        // The restart swap owes the sync unit its job, the wipe swap ends the sync
        if (model[c].shadow_restart) begin
          model[c].shadow_restart = 0;
          if (model[c].phase == P_RESTART) begin
            model[c].phase = P_JOB;
            job_expected[c].due = 1;
            job_expected[c].optional = 0;
            job_expected[c].job = '0;
            job_expected[c].job.channel = CHAN_W'(c);
            job_expected[c].job.task_id = TASK_W'(model[c].task_id);
            job_expected[c].job.generation = corr_mgr_swap.generation;
            job_expected[c].job.sec_slot = model[c].active.code.sec_slot;
            job_expected[c].job.sec_len = model[c].active.code.sec_len;
            job_expected[c].job.k_periods = 3'(model[c].sync_k);
            job_due_block[c] = model_block;
          end else begin
            check(0, $sformatf("channel %0d: restart swap outside a restart", c));
          end
        end else if (model[c].phase == P_WIPE) begin
          model[c].phase = P_NONE;
          model[c].state = M_TRACKING;
          sync_wipe_swaps++;
        end
      end

      // Sync results, a result for a job no longer running is dropped
      if (sync_mgr_result_valid && mgr_sync_result_ready) begin
        automatic int c = int'(sync_mgr_result.channel);
        if (c < NUM_CHANNELS && model[c].phase == P_RUN
            && int'(sync_mgr_result.task_id) == model[c].task_id) begin
          model[c].phase = P_RESULT;
          model[c].advance = int'(sync_mgr_result.delay);
          model[c].polarity = sync_mgr_result.polarity;
          model[c].free_reads = 0;
        end else begin
          model_result_drops++;
        end
      end
      if (dut.u_sync.result_drop != '0) dut_result_drops++;

      // Jobs and cancels
      if (mgr_sync_job_valid && sync_mgr_job_ready) begin
        automatic int c = int'(mgr_sync_job.channel);
        if (mgr_sync_job.cancel) begin
          check(c < NUM_CHANNELS && cancel_expected[c] > 0, $sformatf(
                "sync cancel for channel %0d not expected", c));
          if (c < NUM_CHANNELS && cancel_expected[c] > 0) cancel_expected[c]--;
          sync_cancels_seen++;
        end else begin
          check(c < NUM_CHANNELS && job_expected[c].due, $sformatf(
                "sync job for channel %0d not expected", c));
          if (c < NUM_CHANNELS && job_expected[c].due) begin
            check(mgr_sync_job == job_expected[c].job, $sformatf(
                  "sync job %p expected %p", mgr_sync_job, job_expected[c].job));
            job_expected[c].due = 0;
            if (model[c].phase == P_JOB) model[c].phase = P_RUN;
          end
          sync_jobs_seen++;
        end
        sync_unit_take(mgr_sync_job);
      end

      // The wipe shadow, written by the manager once the shadow is free
      if (dut.wipe_write_valid) begin
        automatic int c = int'(dut.wipe_write.channel);
        check(c < NUM_CHANNELS && model[c].phase == P_RESULT && !model[c].shadow_pending, $sformatf(
              "wipe written for channel %0d outside a held result", c));
        if (c < NUM_CHANNELS) begin
          check(
              dut.wipe_write.polarity == model[c].polarity
                && dut.wipe_write.loop == model[c].followon,
              $sformatf("wipe of channel %0d: polarity or follow-on settings", c));
          model[c].phase = P_WIPE;
          model[c].shadow_pending = 1;
          model[c].shadow_at_sec = 1;
          model[c].shadow = model[c].active;
          model[c].shadow.loop = model[c].followon;
          model[c].shadow.code.sec_wipe = 1;
          model[c].shadow.code.sec_polarity = model[c].polarity;
          sync_wipes++;
        end
      end
      // The manager holds a taken update until its channel is free and
      // matches the task number then.
      if (dut.u_update.update_release) begin
        automatic nco_update_t held = dut.u_update.update_held;
        automatic int c = int'(held.channel);
        if (int'(held.task_id) == model[c].task_id) begin
          model[c].carrier_freq = held.carrier_freq;
          model[c].code_rate = held.code_rate;
        end else begin
          model_drops++;
        end
      end
      if (corr_mgr_slot_read) model_read(int'(corr_mgr_slot_channel));
      if (mgr_host_record_valid && host_mgr_record_ready) begin
        if (swap_expected.size() == 0) begin
          check(0, "SWAP record with no swap report");
        end else begin
          automatic swap_entry_queue_t s = swap_expected.pop_front();
          check(
              mgr_host_record.rtype == REC_SWAP && mgr_host_record.channel == 8'(s.channel)
                && mgr_host_record.generation == GEN_W'(s.generation)
                && mgr_host_record.seq == '0
                && mgr_host_record.sample_time == TIME_W'(s.epoch)
                && mgr_host_record.flags == '0
                && mgr_host_record.payload == PAYLOAD_W'({s.at_sec, 4'(s.version)}),
              $sformatf("SWAP record of channel %0d: %p expected %p", s.channel, mgr_host_record, s
              ));
        end
      end
    end
  end

  // Correlator stand-in: block, slot reads, busy windows and swap reports
  int busy_from_read;

  task automatic run_correlator();
    longint block = 0;
    while (core_rst_n) begin
      @(negedge core_clk);
      corr_mgr_block_valid = 1'b1;
      corr_mgr_block = BLOCK_INDEX_W'(block);
      if (trace) $display("%0t block %0d", $time, block);
      @(negedge core_clk);
      corr_mgr_block_valid = 1'b0;
      repeat ($urandom_range(1, 3)) @(negedge core_clk);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        int length = $urandom_range(12, 40);
        corr_mgr_slot_read = 1'b1;
        corr_mgr_slot_channel = CHAN_W'(c);
        // Busy rises with the read, one clock after it or two clocks after it
        busy_from_read = $urandom_range(0, 2);
        corr_mgr_slot_busy = busy_from_read == 0;
        corr_mgr_slot_busy_channel = CHAN_W'(c);
        @(negedge core_clk);
        corr_mgr_slot_read = 1'b0;
        corr_mgr_slot_busy = busy_from_read < 2;
        @(negedge core_clk);
        corr_mgr_slot_busy = 1'b1;
        // Slot is out now
        begin
          chan_slot_t slot = mgr_corr_slot;
          bit do_swap = slot.enabled && slot.shadow_pending && ($urandom_range(0, 99) < 60);
          repeat (length) @(negedge core_clk);
          if (do_swap) begin
            corr_mgr_swap_valid = 1'b1;
            corr_mgr_swap.channel = CHAN_W'(c);
            corr_mgr_swap.shadow_version = slot.shadow_version;
            corr_mgr_swap.generation = GEN_W'(model[c].generation + 1);
            corr_mgr_swap.epoch_time = {BLOCK_INDEX_W'(block), 10'($urandom_range(0, 1023))};
            if ($urandom_range(0, 1) == 0) corr_mgr_slot_busy = 1'b0;
            @(negedge core_clk);
            corr_mgr_swap_valid = 1'b0;
          end
          corr_mgr_slot_busy = 1'b0;
          if (slot.enabled) schedule_update(c, slot, block);
        end
        repeat ($urandom_range(1, 4)) @(negedge core_clk);
        if (!core_rst_n) return;
      end
      repeat ($urandom_range(2, 20)) @(negedge core_clk);
      block++;
    end
  endtask

  // Loops stand-in
  nco_update_t update_queue[$];
  bit update_late[$];
  int updates_sent;
  int late_updates_sent;

  function automatic void schedule_update(input int c, input chan_slot_t slot, input longint block);
    nco_update_t u;
    int pick = $urandom_range(0, 99);
    if (pick >= 80) return;
    u.channel = CHAN_W'(c);
    u.dump_block = BLOCK_INDEX_W'(block);
    u.task_id = (pick < 65) ? slot.task_id : TASK_W'(slot.task_id - TASK_W'($urandom_range(1, 3)));
    u.carrier_freq = $urandom();
    u.code_rate = $urandom();
    update_queue.push_back(u);
    update_late.push_back($urandom_range(0, 99) < 15);
  endfunction

  task automatic run_loops();
    while (core_rst_n) begin
      @(negedge core_clk);
      if (update_queue.size() != 0) begin
        loops_mgr_update = update_queue.pop_front();
        // A late update waits for the slot read of the channel before its own,
        // so it lands between that read and its own channel's read, before or
        // after the manager has prefetched its channel.
        if (update_late.pop_front()) begin
          int c = int'(loops_mgr_update.channel);
          int previous = (c == 0) ? NUM_CHANNELS - 1 : c - 1;
          longint target = longint'(loops_mgr_update.dump_block) + ((c == 0) ? 0 : 1);
          while (last_read_block[previous] < target && core_rst_n) @(negedge core_clk);
          repeat ($urandom_range(0, 10)) @(negedge core_clk);
          late_updates_sent++;
        end
        loops_mgr_update_valid = 1'b1;
        do begin
          @(posedge core_clk);
        end while (!mgr_loops_update_ready && core_rst_n);
        @(negedge core_clk);
        loops_mgr_update_valid = 1'b0;
        updates_sent++;
      end
    end
  endtask

  // Search stand-in: a result table of four entries with unique tags, answered
  // one to three clocks after the lookup. Entries are replaced now and then.
  logic [15:0] next_tag = 16'd100;

  function automatic acq_entry_t random_acq_entry();
    acq_entry_t entry;
    int len_pick = $urandom_range(0, 5);
    int len = (len_pick == 0) ? 1023 : (len_pick == 1) ? 4092 : (len_pick == 2) ? 10230
        : (len_pick == 3) ? $urandom_range(
        1, 16383
    ) : (len_pick == 4) ? 2046 : $urandom_range(
        1, 40
    );
    entry.valid = 1;
    entry.tag   = next_tag;
    next_tag += 16'($urandom_range(1, 3));
    entry.peak_valid = 4'($urandom_range(0, 15)) | 4'b0001;
    for (int peak = 0; peak < 4; peak++) begin
      longint age = ($urandom_range(
          0, 19
      ) == 0) ? longint'(32'h8000_0000) + longint'($urandom_range(
          0, 4096
      )) : longint'($urandom_range(
          0, 1 << 22
      ));
      entry.handoff[peak].ref_time = TIME_W'(model_block * 1024 - age);
      entry.handoff[peak].code_slot = ($urandom_range(0, 19) == 0) ? 8'($urandom_range(0, 255)) :
          8'($urandom_range(0, 250 - len / 2048));
      entry.handoff[peak].code_len = CHIP_W'(len);
      entry.handoff[peak].desc_index = DESC_W'($urandom_range(0, 7));
      entry.handoff[peak].chip = ($urandom_range(0, 19) == 0) ? 14'($urandom_range(0, 16383)) :
          14'($urandom_range(0, len - 1));
      entry.handoff[peak].frac = $urandom();
      entry.handoff[peak].doppler = 32'($signed($urandom_range(0, 1_049_600)) - 524_800);
    end
    return entry;
  endfunction

  task automatic run_search();
    int refresh = 0;
    foreach (acq_table[n]) acq_table[n] = random_acq_entry();
    while (core_rst_n) begin
      @(posedge core_clk);
      if (mgr_search_lookup_valid) begin
        lookup_t lookup;
        lookup.tag = mgr_search_lookup_tag;
        lookup.peak = mgr_search_lookup_peak;
        lookup.found = 0;
        lookup.handoff = '0;
        foreach (acq_table[n]) begin
          if (acq_table[n].valid && acq_table[n].tag == lookup.tag
              && acq_table[n].peak_valid[lookup.peak]) begin
            lookup.found   = 1;
            lookup.handoff = acq_table[n].handoff[lookup.peak];
          end
        end
        repeat ($urandom_range(1, 3)) @(negedge core_clk);
        search_mgr_lookup_valid = 1'b1;
        search_mgr_lookup_found = lookup.found;
        // Fields of a missing entry are don't-care
        search_mgr_lookup = lookup.found ? lookup.handoff : acq_handoff_t'({$urandom(), $urandom(
            ), $urandom(), $urandom(), $urandom(), $urandom()});
        lookups_seen++;
        lookup_log.push_back(lookup);
        @(negedge core_clk);
        search_mgr_lookup_valid = 1'b0;
        search_mgr_lookup = acq_handoff_t'({
          $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
        });
      end
      if (++refresh == 3000) begin
        refresh = 0;
        acq_table[$urandom_range(0, 3)] = random_acq_entry();
      end
    end
  endtask

  // Sync unit stand-in. A start job is answered after a while with a result
  // for its task, and now and then a stale result is thrown in. A cancel
  // withdraws results not yet presented. The long-busy flag follows a long
  // job from the clock after it is taken until its result is presented or it
  // is cancelled.
  typedef struct {
    longint       due;
    sync_result_t result;
    bit           long_job;
  } pending_result_t;

  pending_result_t pending_results[$];
  int long_jobs_open;

  function automatic void sync_unit_take(input sync_job_t job);
    pending_result_t pending;
    if (job.cancel) begin
      pending_result_t kept[$];
      foreach (pending_results[n]) begin
        if (int'(pending_results[n].result.channel) == int'(job.channel)) begin
          if (pending_results[n].long_job) long_jobs_open--;
        end else begin
          kept.push_back(pending_results[n]);
        end
      end
      pending_results = kept;
      return;
    end
    foreach (pending_results[n])
    check(
        int'(pending_results[n].result.channel) != int'(job.channel)
            || pending_results[n].result.task_id != job.task_id,
        $sformatf("sync job for channel %0d started while its last job still runs", job.channel));
    check(!(job.sec_len > 128 && sync_mgr_long_busy), $sformatf(
          "long sync job for channel %0d sent while the spare regions are busy", job.channel));
    pending.due = longint'($time) + 2 * longint'($urandom_range(50, 900));
    pending.result = '0;
    pending.result.channel = job.channel;
    pending.result.task_id = job.task_id;
    pending.result.delay = SEC_LEN_W'($urandom_range(0, int'(job.sec_len) - 1));
    pending.result.polarity = 1'($urandom_range(0, 1));
    pending.result.peak = $urandom();
    pending.result.second_peak = $urandom();
    pending.long_job = job.sec_len > 128;
    if (pending.long_job) long_jobs_open++;
    pending_results.push_back(pending);
    if ($urandom_range(0, 9) == 0) begin
      // A stale result for the same channel
      pending.due = longint'($time) + 2 * longint'($urandom_range(10, 400));
      pending.result.task_id = job.task_id - TASK_W'($urandom_range(1, 3));
      pending.long_job = 0;
      pending_results.push_back(pending);
    end
  endfunction

  task automatic run_sync();
    int job_stall = 0;
    long_jobs_open = 0;
    pending_results.delete();
    while (core_rst_n) begin
      @(negedge core_clk);
      sync_mgr_job_ready = $urandom_range(0, 9) != 0;
      // Now and then the port stalls for a while, so jobs and cancels queue up
      if (job_stall == 0 && $urandom_range(0, 199) == 0) job_stall = $urandom_range(10, 60);
      if (job_stall != 0) begin
        sync_mgr_job_ready = 1'b0;
        job_stall--;
      end
      if (job_port_held) sync_mgr_job_ready = 1'b0;
      sync_mgr_long_busy = long_jobs_open != 0;
      if (!sync_mgr_result_valid) begin
        foreach (pending_results[n]) begin
          if (pending_results[n].due <= longint'($time)) begin
            pending_result_t pending = pending_results[n];
            pending_results.delete(n);
            if (pending.long_job) long_jobs_open--;
            sync_mgr_result_valid = 1'b1;
            sync_mgr_result = pending.result;
            sync_results_sent++;
            break;
          end
        end
      end else if (mgr_sync_result_ready) begin
        sync_mgr_result_valid = 1'b0;
      end
    end
  endtask

  // Host stand-in, now and then with acknowledgments held off for about three
  // blocks, as a full record ring does
  int ack_stalls;

  task automatic run_host_ready();
    while (core_rst_n) begin
      @(negedge core_clk);
      host_mgr_ack_ready = $urandom_range(0, 99) < 60;
      host_mgr_record_ready = $urandom_range(0, 99) < 70;
      if ($urandom_range(0, 2999) == 0) begin
        ack_stalls++;
        host_mgr_ack_ready = 1'b0;
        // The host takes records from every source within a few clocks even
        // with the ring full, so the SWAP record ready keeps toggling here.
        repeat (3 * NUM_CHANNELS * 40) begin
          @(negedge core_clk);
          if (!core_rst_n) return;
          host_mgr_record_ready = $urandom_range(0, 99) < 70;
        end
      end
    end
  endtask

  logic [15:0] next_cmd_id;

  // SYNC mostly goes to a channel that tracks at one code period
  function automatic int sync_channel(input int fallback);
    int candidates[$];
    for (int c = 0; c < NUM_CHANNELS; c++)
    if (model[c].state == M_TRACKING && model[c].active.loop.tcoh_periods == 1
        && starts[c].size() == 0)
      candidates.push_back(c);
    if (candidates.size() == 0 || $urandom_range(0, 9) < 2) return fallback;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  function automatic logic [31:0] random_sync_arg1();
    logic [31:0] arg = '0;
    int len_pick = $urandom_range(0, 19);
    int len = (len_pick < 5) ? 20 : (len_pick < 9) ? 25 : (len_pick < 13) ? 100
        : (len_pick < 16) ? 1800 : (len_pick < 18) ? $urandom_range(
        2, 1800
    ) : $urandom_range(
        0, 2047
    );
    int slot = ($urandom_range(
        0, 19
    ) == 0) ? $urandom_range(
        0, 1023
    ) : (len <= 1800) ? $urandom_range(
        0, (98304 - len) / 128
    ) : $urandom_range(
        0, 700
    );
    arg[9:0]   = 10'(slot);
    arg[26:16] = 11'(len);
    arg[30:28] = ($urandom_range(0, 19) == 0) ? 3'd0 : 3'($urandom_range(1, 7));
    return arg;
  endfunction

  function automatic cmd_t random_command();
    cmd_t cmd = '0;
    int pick = $urandom_range(0, 99);
    int c = ($urandom_range(
        0, 19
    ) == 0) ? $urandom_range(
        NUM_CHANNELS, 63
    ) : $urandom_range(
        0, NUM_CHANNELS - 1
    );
    int len_pick = $urandom_range(0, 6);
    int len = (len_pick == 0) ? 1023 : (len_pick == 1) ? 4092 : (len_pick == 2) ? 10230
        : (len_pick == 3) ? 2046 : (len_pick == 4) ? 16383
        : (len_pick == 5) ? $urandom_range(
        1, 16383
    ) : $urandom_range(
        1, 40
    );
    int spc_pick = $urandom_range(0, 19);
    cmd.cmd_id = next_cmd_id;
    cmd.args[0][5:0] = 6'(c);
    cmd.args[1][20:16] = 5'($urandom_range(0, 15));
    cmd.args[1][28:24] = ($urandom_range(0, 19) == 0) ? 5'($urandom_range(0, 31)) :
        5'(cmd.args[1][20:16] + 5'($urandom_range(0, 15)));
    cmd.args[5][7:0] = ($urandom_range(0, 19) == 0) ?
        8'($urandom_range(0, 255)) : ($urandom_range(0, 9) < 4) ? 8'd1 : 8'($urandom_range(1, 20));
    cmd.args[5][15:8] = 8'($urandom_range(0, 255) >> $urandom_range(0, 4));
    cmd.args[5][23:16] = 8'($urandom_range(0, 255) >> $urandom_range(0, 4));
    cmd.args[5][31:24] = 8'($urandom_range(0, 255) >> $urandom_range(0, 4));
    if (pick < 35) begin
      cmd.opcode = OP_TRK;
      cmd.desc.samples_per_chip = (spc_pick == 0) ? 6'd0 : (spc_pick < 8) ? 6'd1
          : (spc_pick < 14) ? 6'd2 : (spc_pick < 19) ? 6'd4 : 6'($urandom_range(1, 63));
      cmd.desc.modulation = modulation_e'($urandom_range(0, 2));
      cmd.desc.carrier_ratio = ($urandom_range(0, 9) == 0) ? $urandom() : 32'd2_789_115;
      cmd.desc.chip_rate_word = ($urandom_range(0, 9) == 0) ? 32'h7fff_ff00 :
          32'd107_374_182 + ($urandom() & 32'hffff);
      cmd.desc.if_word = $urandom();
      cmd.args[0][10:8] = 3'($urandom_range(0, 7));
      cmd.args[0][23:16] = ($urandom_range(0, 9) == 0) ? 8'($urandom_range(0, 255)) :
          8'($urandom_range(0, 250 - len / 2048));
      cmd.args[1][13:0] = ($urandom_range(0, 29) == 0) ? 14'd0 : 14'(len);
      cmd.args[2][31:18] = ($urandom_range(0, 19) == 0) ? 14'($urandom_range(0, 16383)) :
          14'($urandom_range(0, len - 1));
      cmd.args[2][17:0] = 18'($urandom());
      cmd.args[3] = ($urandom_range(0, 9) == 0) ? $urandom() :
          32'($signed($urandom_range(0, 1_049_600)) - 524_800);
      begin
        // Rates on the len x 2^22 and 2^31 - 1 limits, and sums that wrap past 2^32
        int rate_pick = $urandom_range(0, 19);
        longint rate_limit = longint'(len) << 22;
        if (rate_limit > 64'h7fff_ffff) rate_limit = 64'h7fff_ffff;
        if (rate_pick < 2) begin
          cmd.args[3] = '0;
          cmd.desc.chip_rate_word = 32'(rate_limit + longint'($urandom_range(0, 2)) - 1);
        end else if (rate_pick == 2) begin
          cmd.desc.carrier_ratio = 32'd2_789_115;
          cmd.args[3] = 32'd524_800;
          cmd.desc.chip_rate_word = 32'hffff_ffff - 32'($urandom_range(0, 600));
        end
      end
      begin
        longint now = model_block * 1024;
        int age_pick = $urandom_range(0, 19);
        longint age = (age_pick == 0) ? -longint'($urandom_range(
            3000, 100000
        )) : (age_pick == 1) ? longint'(32'h8000_0000) + $urandom_range(
            0, 4096
        ) : longint'($urandom_range(
            0, 1 << 24
        ));
        cmd.args[4] = 32'(now - age);
      end
      if ($urandom_range(0, 3) == 0) begin
        // From an ACQ result, mostly one in the table under its descriptor
        int entry = $urandom_range(0, 3);
        int peak = $urandom_range(0, 3);
        cmd.args[0][11] = 1'b1;
        cmd.args[2] = $urandom();
        cmd.args[2][15:0] = ($urandom_range(0, 4) == 0) ? 16'($urandom_range(0, 200)) :
            acq_table[entry].tag;
        cmd.args[2][17:16] = 2'(peak);
        if ($urandom_range(0, 6) != 0)
          cmd.args[0][10:8] = acq_table[entry].handoff[peak].desc_index;
      end
    end else if (pick < 60) begin
      cmd.opcode = OP_RECFG;
      cmd.args[0][8] = $urandom_range(0, 5) == 0;
      // A syncing channel mostly keeps its tcoh
      if (c < NUM_CHANNELS && model[c].state == M_SYNCING && $urandom_range(0, 9) < 6)
        cmd.args[5][7:0] = model[c].active.loop.tcoh_periods;
    end else if (pick < 68) begin
      cmd.opcode = OP_STOP;
    end else if (pick < 78) begin
      cmd.opcode  = OP_LATCH;
      cmd.args[0] = $urandom();
      cmd.args[1] = $urandom();
    end else if (pick < 94) begin
      cmd.opcode = OP_SYNC;
      cmd.args[0][5:0] = 6'(sync_channel(c));
      cmd.args[1] = random_sync_arg1();
    end else if (pick < 97) begin
      cmd.opcode = ($urandom_range(0, 1) == 0) ? OP_ACQ : OP_ABORT;
    end else begin
      cmd.opcode = opcode_e'(8'($urandom_range(8, 255)));
    end

    // A BOC descriptor mostly gets an early spacing inside its lobe
    if ($urandom_range(0, 9) != 0) begin
      modulation_e modulation = cmd.desc.modulation;
      int spc = int'(cmd.desc.samples_per_chip);
      if (cmd.opcode == OP_RECFG && c < NUM_CHANNELS) begin
        modulation = (starts[c].size() != 0) ? starts[c][$].settings.code.modulation
            : model[c].active.code.modulation;
        spc = (starts[c].size() != 0) ? starts[c][$].spc : model[c].spc;
      end
      if ((cmd.opcode inside {OP_TRK, OP_RECFG}) && boc_spacing_bad(
              modulation, spc, int'(cmd.args[1][20:16])
          ))
        cmd.args[1][20:16] = 5'((spc > 0) ? (spc - 1) / 3 : 0);
    end
    return cmd;
  endfunction

  // Sends commands; the acknowledgments are checked by the monitor
  task automatic run_commands(input int count);
    for (int n = 0; n < count && core_rst_n; n++) begin
      cmd_t cmd = random_command();
      next_cmd_id++;
      @(negedge core_clk);
      host_mgr_cmd = cmd;
      host_mgr_cmd_valid = 1'b1;
      do begin
        @(posedge core_clk);
      end while (!mgr_host_cmd_ready && core_rst_n);
      sent_queue.push_back('{cmd, model_block, blocks_announced, longint'($time)});
      if (cmd.opcode == OP_LATCH) latch_in_flight = 1;
      @(negedge core_clk);
      host_mgr_cmd_valid = 1'b0;
      // Half the time the next command follows as soon as the manager takes
      // it, as the dispatcher does, with the acknowledgment still pending
      if ($urandom_range(0, 1) == 0) begin
        while (sent_queue.size() != 0 && core_rst_n) @(posedge core_clk);
      end
      repeat ($urandom_range(0, 30)) @(negedge core_clk);
    end
  endtask

  // Stand-ins stopped in mid-slot leave their outputs as they were
  task automatic idle_inputs();
    host_mgr_cmd_valid = 1'b0;
    corr_mgr_slot_read = 1'b0;
    corr_mgr_slot_busy = 1'b0;
    corr_mgr_block_valid = 1'b0;
    corr_mgr_swap_valid = 1'b0;
    loops_mgr_update_valid = 1'b0;
    host_mgr_ack_ready = 1'b0;
    host_mgr_record_ready = 1'b0;
    search_mgr_lookup_valid = 1'b0;
    sync_mgr_job_ready = 1'b0;
    sync_mgr_long_busy = 1'b0;
    sync_mgr_result_valid = 1'b0;
  endtask

  // Reset while traffic runs
  task automatic apply_reset();
    @(negedge core_clk);
    core_rst_n = 1'b0;
    idle_inputs();
    update_queue.delete();
    update_late.delete();
    ack_seen = 0;
    sent_queue.delete();
    lookup_log.delete();
    pending_results.delete();
    long_jobs_open = 0;
    repeat (3) begin
      @(posedge core_clk);
      check(
          !mgr_host_cmd_ready && !mgr_loops_update_ready && !mgr_host_ack_valid
            && !mgr_host_record_valid && !mgr_search_lookup_valid && !mgr_sync_job_valid
            && !mgr_sync_result_ready,
          "ports idle during reset");
    end
    @(negedge core_clk);
    model_reset();
    core_rst_n = 1'b1;
  endtask

  // Every stand-in stops when the commands are done or a reset arrives
  task automatic run_phase(input int count);
    fork
      run_correlator();
      run_loops();
      run_search();
      run_sync();
      run_host_ready();
      begin
        run_commands(count);
        // Let pending starts and swaps drain
        repeat (4 * NUM_CHANNELS * 60) @(negedge core_clk);
        host_mgr_record_ready = 1'b1;
      end
      @(negedge core_rst_n);
    join_any
    disable fork;
  endtask

  // LATCH burst: a few channels tracking, then LATCH commands for every
  // channel pushed back to back as the dispatcher sends them
  function automatic cmd_t burst_trk(input int c);
    cmd_t cmd = '0;
    cmd.opcode = OP_TRK;
    cmd.args[0][5:0] = 6'(c);
    cmd.desc.samples_per_chip = 6'd1;
    cmd.desc.carrier_ratio = 32'd2_789_115;
    cmd.desc.chip_rate_word = 32'd107_374_182;
    cmd.desc.if_word = $urandom();
    cmd.args[1][13:0] = 14'd1023;
    cmd.args[1][20:16] = 5'd2;
    cmd.args[1][28:24] = 5'd4;
    cmd.args[2][31:18] = 14'($urandom_range(0, 1022));
    cmd.args[3] = 32'($signed($urandom_range(0, 40_000)) - 20_000);
    cmd.args[4] = 32'(model_block * 1024);
    cmd.args[5] = {8'd16, 8'd8, 8'd80, 8'd1};
    return cmd;
  endfunction

  task automatic send_command(input cmd_t cmd, input bit wait_ack);
    cmd.cmd_id = next_cmd_id;
    next_cmd_id++;
    @(negedge core_clk);
    host_mgr_cmd = cmd;
    host_mgr_cmd_valid = 1'b1;
    do begin
      @(posedge core_clk);
    end while (!mgr_host_cmd_ready && core_rst_n);
    sent_queue.push_back('{cmd, model_block, blocks_announced, longint'($time)});
    if (cmd.opcode == OP_LATCH) latch_in_flight = 1;
    @(negedge core_clk);
    host_mgr_cmd_valid = 1'b0;
    if (wait_ack) while (sent_queue.size() != 0 && core_rst_n) @(posedge core_clk);
  endtask

  // Held job port: a job waiting in the port, a cancel and a second job due
  // at the clock the port frees, which must leave in that order
  bit job_port_held = 0;
  int held_port_cases = 0;

  task automatic run_cancel_behind_job();
    cmd_t cmd;
    if (NUM_CHANNELS < 3) return;
    job_port_held = 1;
    for (int c = 0; c < 3; c++) begin
      cmd = '0;
      cmd.opcode = OP_SYNC;
      cmd.args[0][5:0] = 6'(c);
      cmd.args[1] = {1'b0, 3'd1, 1'b0, 11'd20, 6'd0, 10'd3};
      cmd.args[5] = {8'd16, 8'd8, 8'd80, 8'd2};
      send_command(cmd, 1);
    end
    repeat (20 * NUM_CHANNELS * 50) begin
      if (model[0].phase == P_JOB && model[1].phase == P_JOB) break;
      @(posedge core_clk);
    end
    cmd = '0;
    cmd.opcode = OP_STOP;
    cmd.args[0][5:0] = 6'd2;
    send_command(cmd, 1);
    if (model[0].phase == P_JOB && model[1].phase == P_JOB && cancel_expected[2] == 1)
      held_port_cases++;
    for (int c = 0; c < NUM_CHANNELS; c++) job_due_block[c] = model_block;
    job_port_held = 0;
    repeat (4 * NUM_CHANNELS * 50) @(negedge core_clk);
  endtask

  int burst_channels;
  int burst_first_block;
  int burst_last_block;

  task automatic run_latch_burst(input int latches);
    burst_channels = (NUM_CHANNELS < 4) ? NUM_CHANNELS : 4;
    for (int c = 0; c < burst_channels; c++) send_command(burst_trk(c), 1);
    while (model[burst_channels-1].state == M_IDLE && core_rst_n) @(posedge core_clk);
    repeat (NUM_CHANNELS * 50) @(negedge core_clk);
    latch_burst_open  = 1;
    burst_first_block = int'(model_block);
    for (int n = 0; n < latches; n++) begin
      cmd_t cmd = '0;
      cmd.opcode  = OP_LATCH;
      cmd.args[0] = 32'hffff_ffff;
      send_command(cmd, 0);
    end
    while (sent_queue.size() != 0 && core_rst_n) @(posedge core_clk);
    burst_last_block = int'(model_block);
    repeat (4 * NUM_CHANNELS * 50) @(negedge core_clk);
    latch_burst_open = 0;
    run_cancel_behind_job();
  endtask

  // A LATCH before the correlator announces block 0 names block 0
  task automatic first_block_latch();
    cmd_t cmd = '0;
    cmd.opcode  = OP_LATCH;
    cmd.args[0] = 32'hffff_ffff;
    send_command(cmd, 1);
  endtask

  task automatic run_burst_phase(input int latches);
    fork
      begin
        first_block_latch();
        fork
          run_correlator();
        join_none
        run_latch_burst(latches);
      end
      run_loops();
      run_search();
      run_sync();
      begin
        forever begin
          @(negedge core_clk);
          host_mgr_ack_ready = 1'b1;
          host_mgr_record_ready = 1'b1;
        end
      end
      @(negedge core_rst_n);
    join_any
    disable fork;
  endtask

  // What must be settled once traffic has drained
  task automatic end_checks(input string phase);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check(cancel_expected[c] == 0, $sformatf(
            "%s: channel %0d owed %0d sync cancels", phase, c, cancel_expected[c]));
      check(!job_expected[c].due || job_expected[c].optional, $sformatf(
            "%s: channel %0d owed a sync job", phase, c));
    end
    check(lookup_log.size() == 0, $sformatf("%s: %0d lookups with no TRK", phase, lookup_log.size()
          ));
    check(dut_result_drops == model_result_drops, $sformatf(
          "%s: %0d sync results dropped, model %0d", phase, dut_result_drops, model_result_drops));
  endtask

  task automatic check_drops(input string phase);
    check(int'(dut.u_update.update_drop_count) == model_drops, $sformatf(
          "%s: %0d updates dropped, model %0d", phase, dut.u_update.update_drop_count, model_drops
          ));
  endtask

  initial begin
    $display("%0d channels, %0d commands", NUM_CHANNELS, COMMANDS);
    next_cmd_id = '0;
    model_reset();
    repeat (5) @(posedge core_clk);
    core_rst_n = 1'b1;

    // Phase 1, then a core reset in the middle of traffic
    fork
      run_phase(COMMANDS / 2 + 20);
    join_none
    wait (next_cmd_id >= 16'(COMMANDS / 2));
    repeat ($urandom_range(0, 200)) @(negedge core_clk);
    check_drops("before reset");
    apply_reset();

    // The first command is offered in the first clock after reset
    run_phase(COMMANDS - COMMANDS / 2);
    @(negedge core_clk);
    idle_inputs();
    host_mgr_record_ready = 1'b1;
    repeat (50) @(negedge core_clk);
    check_drops("end");
    check(swap_expected.size() == 0, "every swap report produced its SWAP record");
    end_checks("random phases");

    // The random phases must have reached every step of a sync and a TRK from an ACQ result
    check(from_acq_starts > 0, "a TRK from an ACQ result started");
    check(sync_jobs_seen > 0 && sync_wipe_swaps > 0, "a sync ran to its wipe swap");
    check(sync_cancels_seen > 0, "a sync was cancelled");
    check(latch_left > 0, "a LATCH was left behind a waiting latch");

    // LATCH burst after a reset, every LATCH acknowledged before the next is taken
    apply_reset();
    run_burst_phase(BURST_LATCHES);
    @(negedge core_clk);
    idle_inputs();
    end_checks("LATCH burst");
    check(latches_before_block0 == 1, "one LATCH acknowledged before block 0 started");
    check(NUM_CHANNELS < 3 || held_port_cases == 1,
          "cancel queued behind a held job with another due");
    $display("LATCH burst: %0d commands acknowledged between blocks %0d and %0d", BURST_LATCHES,
             burst_first_block, burst_last_block);
    for (int c = 0; c < burst_channels; c++) begin
      automatic string blocks = "";
      foreach (latch_burst_captures[c][n])
      blocks = {blocks, $sformatf(" %0d", latch_burst_captures[c][n])};
      $display("  channel %0d: %0d LATCH captures, at blocks%s", c, latch_burst_captures[c].size(),
               blocks);
      // One capture a block, in consecutive blocks from the first command's
      check(
          latch_burst_captures[c].size() >= 1 && latch_burst_captures[c].size()
              <= burst_last_block - burst_first_block + 2,
          $sformatf("LATCH burst: channel %0d captured %0d times", c, latch_burst_captures[c].size()
          ));
      foreach (latch_burst_captures[c][n])
      if (n > 0)
        check(latch_burst_captures[c][n] == latch_burst_captures[c][n-1] + 1, $sformatf(
              "LATCH burst: channel %0d captures not in consecutive blocks", c));
    end
    for (int c = burst_channels; c < NUM_CHANNELS; c++)
    check(latch_burst_captures[c].size() == 0, $sformatf("LATCH burst: idle channel %0d captured", c
          ));

    $display("%0d updates sent (%0d late), %0d dropped as stale", updates_sent, late_updates_sent,
             model_drops);
    $display("TRKs at len x 2^22 - 1, len x 2^22 and len x 2^22 + 1: %0d, %0d, %0d",
             rate_limit_hits[0], rate_limit_hits[1], rate_limit_hits[2]);
    $display(
        "%0d long acknowledgment stalls, %0d TRKs started more than two blocks after their push",
        ack_stalls, late_starts);
    $display("%0d starts (%0d re-tasks), %0d swaps, %0d latches reached the correlator",
             starts_seen, retasks_seen, swaps_seen, latches_seen);
    $display("%0d lookups, %0d starts from an ACQ result", lookups_seen, from_acq_starts);
    $display(
        "%0d sync restarts, %0d jobs, %0d cancels, %0d results sent, %0d wipes, %0d wipe swaps",
        sync_restarts, sync_jobs_seen, sync_cancels_seen, sync_results_sent, sync_wipes,
        sync_wipe_swaps);
    $display("%0d latch captures, %0d LATCHes left behind a waiting latch", latch_captures,
             latch_left);
    foreach (status_count[status]) $display("%-20s %0d", status.name(), status_count[status]);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge core_clk);
    $display("FAIL: watchdog at %0d clocks", WATCHDOG_CLOCKS);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
