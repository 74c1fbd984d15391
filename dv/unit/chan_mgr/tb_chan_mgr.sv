// Channel manager unit test: random commands against a correlator and loops stand-in
`timescale 1ns / 1ps
module tb_chan_mgr
  import ppy_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    parameter int COMMANDS = 600
);

  localparam int MAX_TCOH_PRODUCT = 163_680_000;
  localparam int WATCHDOG_CLOCKS = 4_000_000;

  logic core_clk = 1'b0;
  logic core_rst_n = 1'b0;
  always #1 core_clk = ~core_clk;

  // DUT ports
  logic         host_mgr_cmd_valid = 1'b0;
  logic         mgr_host_cmd_ready;
  cmd_t         host_mgr_cmd = '0;
  logic         mgr_host_ack_valid;
  logic         host_mgr_ack_ready = 1'b0;
  ack_t         mgr_host_ack;
  logic         mgr_host_record_valid;
  logic         host_mgr_record_ready = 1'b0;
  record_t      mgr_host_record;
  logic         corr_mgr_slot_read = 1'b0;
  channel_t     corr_mgr_slot_channel = '0;
  chan_slot_t   mgr_corr_slot;
  logic         corr_mgr_slot_busy = 1'b0;
  channel_t     corr_mgr_slot_busy_channel = '0;
  logic         corr_mgr_block_valid = 1'b0;
  block_index_t corr_mgr_block = '0;
  logic         corr_mgr_swap_valid = 1'b0;
  swap_report_t corr_mgr_swap = '0;
  logic         loops_mgr_update_valid = 1'b0;
  logic         mgr_loops_update_ready;
  nco_update_t  loops_mgr_update = '0;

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
      .loops_mgr_update          (loops_mgr_update)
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
    M_TRACKING
  } model_state_e;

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
    longint         latch_block;
    int             init_generation;
  } model_channel_t;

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
      model[c].init_generation = 0;
      starts[c].delete();
      last_read_block[c] = -1;
    end
    model_block = 0;
    model_drops = 0;
    latch_in_flight = 0;
    swap_expected.delete();
  endfunction

  // Independent TRK arithmetic, with wide integers and the % operator
  function automatic void trk_math(input cmd_t cmd, input longint start_block,
                                   output logic [31:0] carrier, output logic [31:0] rate,
                                   output bit rate_bad, output bit ref_bad, output int chip,
                                   output logic [31:0] frac, output int mask);
    longint signed doppler;
    longint ratio;
    logic signed [127:0] product;
    logic [31:0] delta;
    logic [127:0] state;
    longint len;
    longint rate_exact;
    doppler = longint'($signed(cmd.args[3]));
    ratio = longint'(cmd.desc.carrier_ratio);
    product = 128'(doppler) * 128'(ratio);
    len = longint'(cmd.args[1][13:0]);
    carrier = cmd.desc.if_word + cmd.args[3];
    // The rate is checked without wrapping, against 2^31 - 1 and len x 2^22
    rate_exact = longint'(cmd.desc.chip_rate_word) + longint'(product >>> 32);
    rate = 32'(rate_exact);
    rate_bad = (rate_exact < 1) || (rate_exact > 64'h7fff_ffff) || (rate_exact > len * (64'd1 << 22));
    delta = 32'(start_block * 1024) - cmd.args[4];
    ref_bad = delta >= 32'h8000_0000;
    state = {64'd0, 18'd0, cmd.args[2][31:18], cmd.args[2][17:0], 14'd0} + 128'(rate) * 128'(delta);
    frac = state[31:0];
    chip = int'((state >> 32) % 128'(len));
    mask = chip % 33;
  endfunction

  function automatic longint tcoh_samples(input int tcoh, input int len, input int spc);
    return longint'(tcoh) * len * spc;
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

  // Expected acknowledgment for a command, applied to the model as it is checked
  longint block_at_push;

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
    status_count[ack.status]++;
    case (cmd.opcode)
      OP_TRK: begin
        int len = int'(cmd.args[1][13:0]);
        int spc = int'(cmd.desc.samples_per_chip);
        int slot = int'(cmd.args[0][23:16]);
        int chip_ref = int'(cmd.args[2][31:18]);
        logic [31:0] carrier, rate, frac;
        bit rate_bad, ref_bad;
        int chip, mask;
        if (!in_range) status = ACK_BAD_CHANNEL;
        else if (spc == 0) status = ACK_BAD_DESCRIPTOR;
        else if (cmd.args[0][11]) status = ACK_TAG_NOT_FOUND;
        else if (len == 0 || slot * 2048 + len > 524288 || chip_ref >= len) status = ACK_BAD_CODE;
        else if (cmd.args[1][20:16] > cmd.args[1][28:24]) status = ACK_BAD_SPACING;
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
          trk_math(cmd, start_block, carrier, rate, rate_bad, ref_bad, chip, frac, mask);
          for (int k = 0; k < 3; k++) begin
            if (cmd.args[3] == '0 && cmd.desc.chip_rate_word == 32'((longint'(len) << 22) + k - 1))
              rate_limit_hits[k]++;
          end
          if (rate_bad) status = ACK_BAD_RATE;
          else if (ref_bad) status = ACK_BAD_REF_TIME;
          else status = ACK_OK;
          if (ack.status != ACK_OK && status == ACK_OK && model_block != block_at_push) begin
            // Another candidate start block may give the reference-time failure
            trk_math(cmd, model_block + 2, carrier, rate, rate_bad, ref_bad, chip, frac, mask);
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
            start.was_running = (model[c].state == M_TRACKING) || (starts[c].size() != 0);
            start.settings = '0;
            start.settings.carrier_ratio = cmd.desc.carrier_ratio;
            start.settings.very_early_spacing = cmd.args[1][28:24];
            start.settings.early_spacing = cmd.args[1][20:16];
            start.settings.loop = loop_of(cmd.args[5], len, spc);
            start.settings.code.modulation = cmd.desc.modulation;
            start.settings.code.code_len = CHIP_W'(len);
            start.settings.code.code_slot = CODE_SLOT_W'(slot);
            start.spc = spc;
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
            starts[c].push_back(start);
          end
        end
        check(ack.status == status, $sformatf(
              "%s: status %s expected %s", what, ack.status.name(), status.name()));
        if (in_range) begin
          check(ack.generation == GEN_W'(model[c].generation), $sformatf(
                "%s: generation %0d expected %0d", what, ack.generation, model[c].generation));
          check(ack.channel == CHAN_W'(c), {what, ": channel"});
        end
      end

      OP_RECFG: begin
        bit running;
        int len, spc;
        chan_settings_t base;
        if (in_range) begin
          running = (model[c].state == M_TRACKING) || (starts[c].size() != 0);
          base = (starts[c].size() != 0) ? starts[c][$].settings : model[c].active;
          spc = (starts[c].size() != 0) ? starts[c][$].spc : model[c].spc;
          len = int'(base.code.code_len);
        end
        if (!in_range) status = ACK_BAD_CHANNEL;
        else if (!running) status = ACK_BAD_STATE;
        else if (cmd.args[1][20:16] > cmd.args[1][28:24]) status = ACK_BAD_SPACING;
        else if (tcoh_bad(int'(cmd.args[5][7:0]), len, spc)) status = ACK_BAD_TCOH;
        else if (bandwidth_bad(cmd.args[5], len, spc)) status = ACK_BAD_BANDWIDTH;
        else if (cmd.args[0][8] && !base.code.sec_wipe) status = ACK_NOT_WIPED;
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
          check(ack.detail == 16'(model[c].shadow_version), {what, ": detail"});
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
          model[c].init_pending = 0;
          model[c].latch_armed = 0;
        end
        if (in_range) begin
          check(ack.generation == GEN_W'(model[c].generation), {what, ": generation"});
        end
      end

      OP_LATCH: begin
        logic [63:0] mask = {cmd.args[1], cmd.args[0]};
        longint latch_block = longint'(ack.start_block);
        check(ack.status == ACK_OK, {what, ": status"});
        check(latch_block >= block_at_push + 1 && latch_block <= model_block + 1, $sformatf(
              "%s: latch block %0d", what, latch_block));
        for (int k = 0; k < NUM_CHANNELS; k++) begin
          bit running = (model[k].state == M_TRACKING)
              || (starts[k].size() != 0 && starts[k][0].block <= latch_block);
          if (mask[k] && running && last_read_block[k] < latch_block) begin
            model[k].latch_armed = 1;
            model[k].latch_block = latch_block;
          end
        end
        latch_in_flight = 0;
      end

      OP_ACQ, OP_ABORT, OP_SYNC: begin
        check(ack.status == ACK_UNSUPPORTED, {what, ": status"});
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
      m.state = M_TRACKING;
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
    enabled = m.state == M_TRACKING;

    e.enabled = enabled;
    e.task_id = TASK_W'(m.task_id);
    e.active = m.active;
    e.carrier_freq = m.carrier_freq;
    e.code_rate = m.code_rate;
    e.shadow_pending = m.shadow_pending;
    e.shadow_version = SHADOW_VERSION_W'(m.shadow_version);
    e.shadow_at_sec_epoch = m.shadow_at_sec;
    e.shadow = m.shadow;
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
    slot_check_due = 1;
    slot_check_channel = c;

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
    if (!e.enabled) return;
    check(a.task_id == e.task_id, $sformatf("%s: task %0d expected %0d", what, a.task_id, e.task_id
          ));
    check(a.active == e.active, {what, ": active settings"});
    check(a.carrier_freq == e.carrier_freq && a.code_rate == e.code_rate, {what, ": NCO words"});
    check(a.shadow_pending == e.shadow_pending, {what, ": shadow pending"});
    if (e.shadow_pending) begin
      check(
          a.shadow == e.shadow && a.shadow_version == e.shadow_version
            && a.shadow_at_sec_epoch == e.shadow_at_sec_epoch,
          {what, ": shadow"});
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
    if (slot_expected_latch_known) begin
      check(a.latch_pending == e.latch_pending, {what, ": latch pending"});
      if (e.latch_pending) check(a.latch_block == e.latch_block, {what, ": latch block"});
    end
  endtask

  // Monitor: model updates in clock order. Acknowledgments come in command
  // order and each is applied to the model in the clock it first shows.
  typedef struct {
    cmd_t   cmd;
    longint block;
  } sent_t;

  sent_t sent_queue[$];
  bit    ack_seen;

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      slot_check_due = 0;
    end else begin
      if (slot_check_due) begin
        compare_slot();
        slot_check_due = 0;
      end
      if (corr_mgr_block_valid) model_block = longint'(corr_mgr_block);
      if (mgr_host_ack_valid && !ack_seen) begin
        if (sent_queue.size() == 0) begin
          check(0, "acknowledgment with no command sent");
        end else begin
          block_at_push = sent_queue[0].block;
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
      end
      if (loops_mgr_update_valid && mgr_loops_update_ready) begin
        automatic int c = int'(loops_mgr_update.channel);
        if (int'(loops_mgr_update.task_id) == model[c].task_id) begin
          model[c].carrier_freq = loops_mgr_update.carrier_freq;
          model[c].code_rate = loops_mgr_update.code_rate;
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
        repeat (3 * NUM_CHANNELS * 40) begin
          @(negedge core_clk);
          if (!core_rst_n) return;
        end
      end
    end
  endtask

  logic [15:0] next_cmd_id;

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
    cmd.args[5][7:0] = ($urandom_range(0, 19) == 0) ? 8'($urandom_range(0, 255)) :
        8'($urandom_range(1, 20));
    cmd.args[5][15:8] = 8'($urandom_range(0, 255) >> $urandom_range(0, 4));
    cmd.args[5][23:16] = 8'($urandom_range(0, 255) >> $urandom_range(0, 4));
    cmd.args[5][31:24] = 8'($urandom_range(0, 255) >> $urandom_range(0, 4));
    if (pick < 40) begin
      cmd.opcode = OP_TRK;
      cmd.desc.samples_per_chip = (spc_pick == 0) ? 6'd0 : (spc_pick < 8) ? 6'd1
          : (spc_pick < 14) ? 6'd2 : (spc_pick < 19) ? 6'd4 : 6'($urandom_range(1, 63));
      cmd.desc.modulation = modulation_e'($urandom_range(0, 2));
      cmd.desc.carrier_ratio = ($urandom_range(0, 9) == 0) ? $urandom() : 32'd2_789_115;
      cmd.desc.chip_rate_word = ($urandom_range(0, 9) == 0) ? 32'h7fff_ff00 :
          32'd107_374_182 + ($urandom() & 32'hffff);
      cmd.desc.if_word = $urandom();
      cmd.args[0][11] = $urandom_range(0, 24) == 0;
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
    end else if (pick < 70) begin
      cmd.opcode = OP_RECFG;
      cmd.args[0][8] = $urandom_range(0, 9) == 0;
    end else if (pick < 82) begin
      cmd.opcode = OP_STOP;
    end else if (pick < 92) begin
      cmd.opcode  = OP_LATCH;
      cmd.args[0] = $urandom();
      cmd.args[1] = $urandom();
    end else if (pick < 97) begin
      cmd.opcode = opcode_e'($urandom_range(1, 2) == 1 ? OP_ACQ : OP_SYNC);
      if ($urandom_range(0, 1) == 0) cmd.opcode = OP_ABORT;
    end else begin
      cmd.opcode = opcode_e'(8'($urandom_range(8, 255)));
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
      sent_queue.push_back('{cmd, model_block});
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
    repeat (3) begin
      @(posedge core_clk);
      check(
          !mgr_host_cmd_ready && !mgr_loops_update_ready && !mgr_host_ack_valid
            && !mgr_host_record_valid,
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

    $display("%0d updates sent (%0d late), %0d dropped as stale", updates_sent, late_updates_sent,
             model_drops);
    $display("TRKs at len x 2^22 - 1, len x 2^22 and len x 2^22 + 1: %0d, %0d, %0d",
             rate_limit_hits[0], rate_limit_hits[1], rate_limit_hits[2]);
    $display(
        "%0d long acknowledgment stalls, %0d TRKs started more than two blocks after their push",
        ack_stalls, late_starts);
    $display("%0d starts (%0d re-tasks), %0d swaps, %0d latches reached the correlator",
             starts_seen, retasks_seen, swaps_seen, latches_seen);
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
