// Top-level search tests
`include "ppy_tb_search_model.svh"

// One pushed ACQ and what came back for it
class ppy_tb_acq_launch;
  int id;
  ppy_tb_acq_config cfg;
  longint unsigned push_time;
  int unsigned front_end_resets_at_push;
  longint unsigned expected_start;
  bit acked;
  bit [511:0] ack;
  bit have_record;
  bit [511:0] record;
  ppy_tb_acq_result result;
endclass

// Search scoreboard and shared steps of the search tests
virtual class ppy_tb_search_test extends ppy_tb_test;
  localparam int DescL1ca = 4;
  localparam int DescEmpty = 5;
  localparam int DescL1Narrow = 6;
  localparam real L1caIf = 4.092e6;
  localparam bit [15:0] RegSnapThreshold = 16'h0080;

  ppy_tb_search_model search;
  ppy_tb_acq_launch launches[int];
  ppy_tb_acq_launch by_tag[int];
  ppy_tb_acq_launch table_entries[$];
  bit handoff_unreachable[int];
  longint handoff_target[int];
  int unsigned blocks_before[int];
  longint unsigned aligned_start;
  ppy_tb_rng reader_rng;
  bit reader_seq_known;
  int unsigned reader_next_seq;
  bit paused;
  int unsigned search_records;
  int unsigned acq_checked;
  int unsigned handoffs_exact;
  int unsigned handoffs_unchecked;
  int unsigned front_end_resets;

  function new(ppy_tb_env test_env);
    super.new(test_env);
    search = new(env.model, env.num_lanes);
    reader_rng = new(env.seed ^ 64'h5ea4);
  endfunction

  // The environment's reader hands every record to the channel model, which does not know the
  // search yet. This reader takes its place for the search tests: search records are checked
  // here and the rest go to the channel model as before.
  task automatic start_search_reader();
    env.reader_paused = 1;
    fork
      search_reader();
    join_none
  endtask

  local task automatic search_reader();
    forever begin
      bit [31:0] done_count;
      bit [1:0] resp;
      bit done;
      env.core_cycles(env.poll_min + reader_rng.below(env.poll_span));
      if (!env.reader_active || paused || !env.core_vif.rst_n) continue;
      env.axil.read(RegRingDone, done_count, resp, done);
      if (!done || !env.reader_active) continue;
      if (resp != RespOkay) $error("RING_DONE read: response %0d", resp);
      if (done_count - env.last_done > 32'h8000_0000)
        $error("RING_DONE went back from %0d to %0d", env.last_done, done_count);
      env.last_done = done_count;
      if (env.consumed == done_count) continue;
      while (env.consumed != done_count) begin
        take(env.consumed);
        env.consumed++;
      end
      env.write_reg(RegRingRead, env.consumed);
    end
  endtask

  local function void take(int unsigned index);
    bit [39:0] addr = env.memory.slot_address(index);
    bit [511:0] record;
    int kind;
    int unsigned seq;
    if (!env.memory.line_index.exists(addr) || env.memory.line_index[addr] != index) begin
      $error("ring slot of record %0d (%h) does not hold it", index, addr);
      return;
    end
    record = env.memory.read_record(addr);
    kind = record_type(record);
    seq = record_seq(record);
    if (env.show_records)
      $display("record %0d: %s %h", index, record_name(record), record[511:128]);
    // Records lost to a write error leave a hole in the sequence numbers
    if (reader_seq_known && seq != reader_next_seq &&
        !(env.write_error_expected && seq - reader_next_seq < 32'h8000_0000))
      $error("sequence %0d after %0d: %s", seq, reader_next_seq - 1, record_name(record));
    reader_seq_known = 1;
    reader_next_seq  = seq + 1;

    if (is_search_record(record)) begin
      env.model.next_seq = longint'(seq) + 1;
      env.model.records_checked++;
      search_records++;
      if (kind == REC_ACK) take_search_ack(record);
      else take_acq_record(record);
    end else begin
      if (kind == REC_ACK && int'(record[2*64+16+:8]) == OP_TRK) prepare_trk(record);
      env.model.check_record(record);
      if (kind == REC_ACK) after_trk(record);
    end

    env.records.push_back(record);
    env.type_count[kind] = env.type_count.exists(kind) ? env.type_count[kind] + 1 : 1;
    case (kind)
      REC_ACK: begin
        int id = int'(record[2*64+:16]);
        if (env.acks.exists(id)) $error("second ACK for command %0d: %s", id, record_name(record));
        else if (!env.pushed_opcode.exists(id))
          $error("ACK for command %0d that was never pushed", id);
        env.acks[id] = record;
      end
      REC_DUMP: begin
        bit [511:0] queue[$];
        int channel = record_channel(record);
        if (env.dumps.exists(channel)) queue = env.dumps[channel];
        queue.push_back(record);
        env.dumps[channel] = queue;
      end
      REC_SWAP: begin
        bit [511:0] queue[$];
        int channel = record_channel(record);
        if (env.swaps.exists(channel)) queue = env.swaps[channel];
        queue.push_back(record);
        env.swaps[channel] = queue;
      end
      REC_LATCH: env.latches.push_back(record);
      REC_OVERFLOW: env.overflow_total += record_beat(record, 2);
      default: ;
    endcase
    ->env.record_seen;
  endfunction

  static function bit is_search_record(bit [511:0] record);
    if (record_type(record) == REC_ACQ) return 1;
    return record_type(record) == REC_ACK && int'(record[2*64+16+:8]) inside {OP_ACQ, OP_ABORT};
  endfunction

  // ACK of an ACQ or an ABORT: channel and generation 0, the ACQ's tag in the detail field
  local function void take_search_ack(bit [511:0] record);
    int id = int'(record[2*64+:16]);
    int opcode = int'(record[2*64+16+:8]);
    int status = int'(record[2*64+24+:8]);
    if (env.model.commands.exists(id)) begin
      env.model.commands[id].acked = 1;
      env.model.commands[id].status = status;
      env.model.commands[id].ack_time = record_time(record);
    end
    if (record_channel(record) != 0 || record_generation(record) != 0)
      $error(
          "%s: an ACQ or ABORT acknowledgment names channel %0d generation %0d",
          record_name(
              record
          ),
          record_channel(
              record
          ),
          record_generation(
              record
          )
      );
    if (opcode == OP_ABORT && status != ACK_OK)
      $error("ABORT (cmd %0d) acknowledged %s", id, status_name(status));
    if (opcode == OP_ABORT && record[2*64+32+:16] != 0)
      $error("ABORT (cmd %0d) acknowledged with detail %0d", id, record[2*64+32+:16]);
    if (opcode != OP_ACQ) return;
    if (!launches.exists(id)) begin
      $error("ACK of ACQ command %0d that the test did not launch", id);
      return;
    end
    if (launches[id].acked) $error("second ACK for ACQ command %0d", id);
    launches[id].acked = 1;
    launches[id].ack   = record;
    if (int'(record[2*64+32+:16]) != int'(launches[id].cfg.tag))
      $error(
          "ACK of ACQ command %0d carries detail %0d, its tag is %0d",
          id,
          record[2*64+32+:16],
          launches[id].cfg.tag
      );
  endfunction

  // REC_ACQ against the search model
  local function void take_acq_record(bit [511:0] record);
    int unsigned tag = record[7*64+:16];
    ppy_tb_acq_launch launch;
    ppy_tb_acq_config cfg;
    longint unsigned start = record_time(record);
    longint unsigned earliest;
    int flags = record_flags(record);
    if (!by_tag.exists(tag)) begin
      $error("%s names tag %0d, which no ACQ used", record_name(record), tag);
      return;
    end
    launch = by_tag[tag];
    cfg = launch.cfg;
    if (launch.have_record) $error("second REC_ACQ for tag %0d", tag);
    launch.have_record = 1;
    launch.record = record;
    if (!launch.acked || env.ack_status(launch.ack) != ACK_OK)
      $error("REC_ACQ for tag %0d, whose ACQ was not acknowledged OK before it", tag);
    if (record_channel(record) != 0 || record_generation(record) != 0)
      $error("%s: channel and generation must be 0", record_name(record));
    if (launch.expected_start != 0 && start != launch.expected_start)
      $error(
          "REC_ACQ tag %0d: S0 %0d, the idle search was asked at %0d, so %0d expected",
          tag,
          start,
          launch.push_time,
          launch.expected_start
      );
    // A front-end reset after the push drops the partial block and reuses its sample times, so
    // the capture can start at the block that held the push
    earliest = front_end_resets != launch.front_end_resets_at_push ?
        1024 * (launch.push_time / 1024) : launch.push_time;
    if (start % 1024 != 0 || (!cfg.reuse && start + TIME_SLACK < earliest))
      $error(
          "REC_ACQ tag %0d: S0 %0d is not a block start after the push at %0d",
          tag,
          start,
          launch.push_time
      );

    // Stopped searches carry no peak and never enter the table
    if (flags[FLAG_TRUNCATED]) begin
      for (int i = 0; i < 4; i++)
      if (record[(2+i)*64+44]) $error("truncated REC_ACQ tag %0d has valid peak %0d", tag, i);
      $display("search: tag %0d stopped early (flags %h)", tag, flags);
      return;
    end
    if (flags != 0) $error("REC_ACQ tag %0d: flags %h", tag, flags);

    // Snapshot, captured or reused
    if (!cfg.reuse) begin
      if (record_time(launch.ack) + 1 < start + cfg.snapshot_samples() * cfg.decimation())
        $error(
            "ACQ tag %0d acknowledged at %0d, before its capture from %0d could end",
            tag,
            record_time(
                launch.ack
            ),
            start
        );
      if (!search.capture(
              start, cfg.decimation(), cfg.snapshot_samples(), cfg.if_word, env.model.snap_threshold
          ))
        return;
    end else begin
      if (!search.snap_valid || search.snap_start != start ||
          search.snap_decimation != cfg.decimation() ||
          search.snap_samples != cfg.snapshot_samples())
        $error(
            "REC_ACQ tag %0d reused a snapshot from %0d, the model holds one from %0d",
            tag,
            start,
            search.snap_start
        );
    end
    launch.result = new();
    search.search(cfg, launch.result);
    compare_acq(record, launch);

    // Result table of the last four, newest first
    table_entries.push_front(launch);
    if (table_entries.size() > 4) void'(table_entries.pop_back());
  endfunction

  // The cycle count is N clocks a pass plus a tail of about 2 NL clocks and, per post-pass, a
  // preload of up to NL values and a drain of about NL clocks. We allow twice that and a few
  // tens of clocks per peak.
  local function void compare_acq(bit [511:0] record, ppy_tb_acq_launch launch);
    ppy_tb_acq_result expected = launch.result;
    ppy_tb_acq_config cfg = launch.cfg;
    longint unsigned cycles = longint'(record[7*64+34+:30]) << 6;
    longint unsigned floor_cycles = cfg.snapshot_samples() * expected.passes();
    longint unsigned tail = 4 * env.num_lanes + 256 +
        expected.post_passes * (4 * env.num_lanes + 256);
    int errors = 0;
    acq_checked++;
    for (int i = 0; i < 4; i++) begin
      bit [63:0] want = ppy_tb_search_model::peak_beat(expected.peaks[i]);
      bit [63:0] seen = record_beat(record, 2 + i);
      bit [63:0] mask = expected.peaks[i].valid ? '1 : 64'h0000_FF00_0000_0000;
      if ((seen & mask) != (want & mask)) begin
        errors++;
        $error(
            "REC_ACQ tag %0d peak %0d: resolved %0d folded %0d bin %0d offset %h valid %0b refinement %h value %h, model %0d %0d %0d %h %0b %h %h",
            cfg.tag, i, seen[15:0], seen[31:16], seen[39:32], seen[43:40], seen[44], seen[47:45],
            seen[63:48], want[15:0], want[31:16], want[39:32], want[43:40], want[44], want[47:45],
            want[63:48]);
      end
    end
    if (record[6*64+:40] != expected.noise[39:0]) begin
      errors++;
      $error("REC_ACQ tag %0d: noise sum %0d, model %0d", cfg.tag, record[6*64+:40],
             expected.noise);
    end
    if (longint'(record[6*64+40+:24]) != expected.cells) begin
      errors++;
      $error("REC_ACQ tag %0d: cell count %0d, model %0d", cfg.tag, record[6*64+40+:24],
             expected.cells);
    end
    if (int'(record[7*64+16+:18]) != int'(expected.passes())) begin
      errors++;
      $error("REC_ACQ tag %0d: pass count %0d, model %0d main and %0d post", cfg.tag,
             record[7*64+16+:18], expected.main_passes, expected.post_passes);
    end
    if (cycles + 63 < floor_cycles || cycles > floor_cycles + tail) begin
      errors++;
      $error("REC_ACQ tag %0d: %0d cycles, the passes take %0d and the tail at most %0d", cfg.tag,
             cycles, floor_cycles, tail);
    end
    $display("search: tag %0d (%s) S0 %0d, %0d passes, %0d cycles, %0d cells, %s", cfg.tag,
             cfg.describe(), record_time(record), expected.passes(), cycles, expected.cells,
             errors == 0 ? "matches the model" : "DIFFERS from the model");
    for (int i = 0; i < 4; i++)
    if (expected.peaks[i].valid)
      $display(
          "search:   peak %0d bin %0d folded %0d resolved %0d offset %0d refinement %0d value %0d handoff chip %0d frac %h",
          i,
          expected.peaks[i].bin,
          expected.peaks[i].folded,
          expected.peaks[i].resolved,
          expected.peaks[i].offset,
          expected.peaks[i].code_refinement,
          expected.peaks[i].value,
          expected.peaks[i].handoff_chip,
          expected.peaks[i].handoff_frac
      );
  endfunction

  function ppy_tb_acq_launch table_lookup(int unsigned tag);
    foreach (table_entries[n]) if (table_entries[n].cfg.tag == tag) return table_entries[n];
    return null;
  endfunction

  // A TRK with from_acq as the channel model must see it after the lookup. The newest entry of
  // the tag decides on its own. A valid peak becomes the explicit TRK with the result's values
  // and S_ref at S0, so the remaining checks are the channel model's, and a descriptor other
  // than the ACQ's becomes an empty one, which it answers with BAD_DESCRIPTOR. A missing tag or
  // an invalid peak stays from_acq, which it answers with TAG_NOT_FOUND.
  function void resolve_handoff(ppy_model_cmd cmd);
    ppy_tb_acq_launch launch = table_lookup(cmd.args[2][15:0]);
    ppy_tb_acq_peak peak;
    if (launch == null) return;
    peak = launch.result.peaks[cmd.args[2][17:16]];
    if (!peak.valid) return;
    cmd.args[0][11] = 0;
    if (cmd.args[0][10:8] != launch.cfg.descriptor) begin
      cmd.desc_cfg = 0;
      return;
    end
    cmd.args[0][23:16] = 8'(launch.cfg.slot);
    cmd.args[1][13:0] = 14'(launch.cfg.len);
    cmd.args[2] = {14'(peak.handoff_chip), peak.handoff_frac[31:14]};
    cmd.args[3] = peak.doppler;
    cmd.args[4] = 32'(record_time(launch.record));
  endfunction

  // Status that the model gives a TRK with from_acq pushed now
  function int handoff_status(bit [31:0] args[6]);
    ppy_model_cmd cmd = new();
    int unsigned descriptor = args[0][10:8];
    int unsigned allowed[$];
    cmd.opcode = OP_TRK;
    foreach (args[a]) cmd.args[a] = args[a];
    cmd.push_time = env.model.store.num_samples;
    cmd.ack_time = cmd.push_time;
    cmd.desc_cfg = env.model.desc_cfg[descriptor];
    cmd.desc_chip_rate = env.model.desc_chip_rate[descriptor];
    cmd.desc_ratio = env.model.desc_ratio[descriptor];
    resolve_handoff(cmd);
    env.model.allowed_statuses(cmd, allowed);
    if (allowed.size() != 1) begin
      $error("TRK from tag %0d peak %0d: the model allows %0d statuses", args[2][15:0],
             args[2][17:16], allowed.size());
      return allowed.size() == 0 ? -1 : int'(allowed[0]);
    end
    return int'(allowed[0]);
  endfunction

  // TRK with from_acq: the channel model takes explicit parameters only, so the accepted TRK
  // is rewritten as the explicit TRK that starts the channel in the same code state. A
  // fraction that 18 bits cannot carry is reached through the reference time; when the rate
  // has too many trailing zeros for that, the channel is left unchecked and the count says so.
  local function void prepare_trk(bit [511:0] ack);
    int id = int'(ack[2*64+:16]);
    ppy_model_cmd cmd;
    ppy_tb_acq_launch launch;
    ppy_tb_acq_peak peak;
    longint unsigned block = env.ack_start_block(ack);
    longint product, rate, delta, target, low, solution, remainder;
    longint span;
    if (!env.model.commands.exists(id)) return;
    cmd = env.model.commands[id];
    if (!cmd.args[0][11]) return;

    // A TAG_NOT_FOUND is left from_acq, because the block may have looked the tag up just
    // before a result that the model already holds entered the table
    launch = table_lookup(cmd.args[2][15:0]);
    if (env.ack_status(ack) != ACK_OK) begin
      if (env.ack_status(ack) != ACK_TAG_NOT_FOUND) resolve_handoff(cmd);
      return;
    end
    if (launch == null) begin
      $error("TRK (cmd %0d) accepted with tag %0d, which the model's result table does not hold",
             id, cmd.args[2][15:0]);
      return;
    end
    peak = launch.result.peaks[cmd.args[2][17:16]];
    if (!peak.valid) begin
      $error("TRK (cmd %0d) accepted for invalid peak %0d of tag %0d", id, cmd.args[2][17:16],
             launch.cfg.tag);
      return;
    end
    if (cmd.args[0][10:8] != launch.cfg.descriptor)
      $error(
          "TRK (cmd %0d) names descriptor %0d, the ACQ used %0d",
          id,
          cmd.args[0][10:8],
          launch.cfg.descriptor
      );

    // Code state at the start block, as TRK propagates it
    product = longint'(signed'(peak.doppler)) * longint'({32'd0, launch.cfg.ratio});
    rate = longint'({32'd0, launch.cfg.chip_rate}) + (product >>> 32);
    rate = longint'({32'd0, rate[31:0]});
    delta = longint'((1024 * block - record_time(launch.record)) & 64'hFFFF_FFFF);
    span = longint'(launch.cfg.len) << 32;
    target = ppy_tb_search_model::wrap_position(
        (longint'(peak.handoff_chip) << 32) + longint'({32'd0, peak.handoff_frac}) +
        ppy_tb_search_model::wrap_position(
            rate * delta, launch.cfg.len
        ),
        launch.cfg.len
    );

    // Explicit form: rate x delta' supplies the low 14 fraction bits
    low = target & 64'h3FFF;
    solution = -1;
    for (longint d = 0; d < 16384; d++)
    if (((rate * d) & 64'h3FFF) == low) begin
      solution = d;
      break;
    end
    if (solution < 0) solution = 0;
    remainder = ppy_tb_search_model::wrap_position(target - rate * solution, launch.cfg.len);
    cmd.args[0][11] = 0;
    cmd.args[0][23:16] = 8'(launch.cfg.slot);
    cmd.args[1][13:0] = 14'(launch.cfg.len);
    cmd.args[2] = {14'(remainder >> 32), remainder[31:14]};
    cmd.args[3] = peak.doppler;
    cmd.args[4] = 32'(1024 * block - longint'(solution));
    if (remainder[13:0] == 0) handoffs_exact++;
    else begin
      handoff_unreachable[id] = 1;
      handoff_target[id] = target;
      blocks_before[id] = env.model.channels[cmd.channel()].blocks_run;
    end
    $display("search: TRK cmd %0d from tag %0d starts channel %0d at block %0d", id,
             launch.cfg.tag, cmd.channel(), block);
  endfunction

  // When the explicit form cannot carry the start state, the channel model has just started
  // the task and run no block yet, so its code state is set here
  local function void after_trk(bit [511:0] ack);
    int id = int'(ack[2*64+:16]);
    ppy_model_channel channel;
    ppy_model_cmd cmd;
    longint target;
    if (!handoff_unreachable.exists(id)) return;
    cmd = env.model.commands[id];
    channel = env.model.channels[cmd.channel()];
    target = handoff_target[id];
    if (channel.mode == ppy_model_channel::RUN && channel.task_cmd == cmd &&
        channel.blocks_run == blocks_before[id]) begin
      channel.st.chip = int'(target >> 32);
      channel.st.code_frac = target[31:0];
      channel.st.mask_index = channel.st.chip % 33;
      handoffs_exact++;
      return;
    end
    channel.mode = ppy_model_channel::LOST;
    channel.tasks_lost++;
    handoffs_unchecked++;
    $display(
        "search: TRK cmd %0d: the channel model ran on before its start state was set, its records are not checked",
        id);
  endfunction

  // Commands

  function void acq_args(output bit [31:0] args[6], input int tag, int descriptor, int slot,
                         int spc_code, int fold_code, int len, int nnc, int tcoh, bit [31:0] first,
                         bit [31:0] step, int bin_count, bit sideband = 0, bit reuse = 0,
                         bit window = 0, int window_start = 0, int window_len = 0);
    args[0] = {2'(fold_code), 2'(spc_code), 8'(slot), 1'b0, 3'(descriptor), 16'(tag)};
    args[1] = {8'(tcoh), 8'(nnc), 2'd0, 14'(len)};
    args[2] = first;
    args[3] = step;
    args[4] = {21'd0, window, reuse, sideband, 8'(bin_count)};
    args[5] = {2'd0, 14'(window_len), 2'd0, 14'(window_start)};
  endfunction

  // Pushes an ACQ and notes it for the scoreboard; returns the command ID
  task automatic push_acq(bit [31:0] args[6], output int id, input bit allow_full = 0);
    ppy_tb_acq_launch launch = new();
    launch.cfg = new();
    launch.cfg.decode(args);
    launch.cfg.take_descriptor(env.model);
    launch.push_time = env.fe.core_time;
    launch.front_end_resets_at_push = front_end_resets;
    if (aligned_start != 0 && aligned_start > launch.push_time &&
        aligned_start - launch.push_time < 1024)
      launch.expected_start = aligned_start;
    aligned_start = 0;
    env.push(OP_ACQ, args, id, allow_full);
    if (id < 0) return;
    launch.id = id;
    launches[id] = launch;
    by_tag[launch.cfg.tag] = launch;
  endtask

  task automatic wait_acq_ack(int id, int expect_status, string what,
                              int unsigned timeout = 4_000_000);
    bit [511:0] ack;
    env.wait_ack(id, ack, timeout);
    if (ack != '0 && env.ack_status(ack) != expect_status)
      $error(
          "%s (cmd %0d): status %s, expected %s",
          what,
          id,
          status_name(
              env.ack_status(ack)
          ),
          status_name(
              expect_status
          )
      );
  endtask

  task automatic acq(bit [31:0] args[6], int expect_status, string what, output int id);
    push_acq(args, id);
    if (id >= 0) wait_acq_ack(id, expect_status, what);
  endtask

  task automatic wait_acq_record(int id, string what, int unsigned timeout = 6_000_000);
    longint unsigned limit = env.cycle + timeout;
    while (env.cycle < limit && !launches[id].have_record) @(posedge env.core_vif.clk);
    if (!launches[id].have_record)
      $error(
          "%s: no REC_ACQ for tag %0d within %0d core clocks", what, launches[id].cfg.tag, timeout
      );
  endtask

  // ACQ that a field check must reject, with the status of the first failing check
  task automatic reject(bit [31:0] args[6], string what);
    ppy_tb_acq_config cfg = new();
    int id;
    int expected;
    cfg.decode(args);
    cfg.take_descriptor(env.model);
    expected = cfg.check_status(env.num_lanes);
    if (expected == ACK_OK) $error("%s: the model accepts this ACQ", what);
    acq(args, expected, what, id);
  endtask

  // Truth from the stimulus

  function real cyclic_distance(real a, real b, real period);
    real d = a - b;
    d = d - period * $floor(d / period);
    return d > period / 2.0 ? period - d : d;
  endfunction

  // The lane phase is taken at the centre of the first snapshot sample
  function void check_acq_truth(ppy_tb_acq_launch launch, ppy_tb_signal signal, string what,
                                bit check_handoff = 0, int peak_index = 0);
    ppy_tb_acq_config cfg = launch.cfg;
    ppy_tb_acq_peak   peak;
    longint unsigned  start;
    real centre, truth_samples, step_hz, truth_hz, bin_hz, refined_hz, handoff_chips;
    if (!launch.have_record || launch.result == null) begin
      $error("%s: no result to check", what);
      return;
    end
    start = record_time(launch.record);
    peak  = launch.result.peaks[peak_index];
    if (!peak.valid) begin
      $error("%s: peak %0d is not valid", what, peak_index);
      return;
    end
    centre = env.fe.time_of(start) + 0.5 * real'(cfg.decimation() - 1) / SampleRateHz;
    truth_samples = signal.code_phase(centre) * real'(cfg.spc());
    step_hz = real'(signed'(cfg.step)) / TwoTo32 * SampleRateHz;
    truth_hz = signal.doppler_hz + signal.doppler_rate_hz_s * centre;
    bin_hz = real'(signed'(cfg.bin_doppler(peak.bin))) / TwoTo32 * SampleRateHz;
    refined_hz = real'(signed'(peak.doppler)) / TwoTo32 * SampleRateHz;
    handoff_chips = real'(peak.handoff_chip) + real'(peak.handoff_frac) / TwoTo32;
    $display(
        "truth: %s phase %.2f samples (resolved %0d), Doppler %.1f Hz (bin %.1f, refined %.1f), chip at S0 %.3f (handoff %.3f)",
        what, truth_samples, peak.resolved, truth_hz, bin_hz, refined_hz, signal.code_phase(
        env.fe.time_of(start)), handoff_chips);

    // Near rule of the peak list: within one chip
    if (cyclic_distance(
            real'(peak.resolved), truth_samples, real'(cfg.len * cfg.spc())
        ) > real'(cfg.spc()))
      $error(
          "%s: resolved phase %0d samples, the signal is at %.2f",
          what,
          peak.resolved,
          truth_samples
      );
    if (absolute(bin_hz - truth_hz) > 0.5 * absolute(step_hz) + 0.125 * absolute(step_hz))
      $error(
          "%s: bin at %.1f Hz, the signal is at %.1f Hz (step %.1f)",
          what,
          bin_hz,
          truth_hz,
          step_hz
      );
    if (absolute(refined_hz - truth_hz) > 0.5 * absolute(step_hz))
      $error(
          "%s: refined Doppler %.1f Hz, the signal is at %.1f Hz (step %.1f)",
          what,
          refined_hz,
          truth_hz,
          step_hz
      );
    // The replica stream starts half a lane off the chip edge, so the handoff lands within
    // half a lane (1/(2 spc) chip) of the signal apart from noise and the residual Doppler.
    // Only the handoff tests ask for the half-chip limit.
    if (check_handoff && cyclic_distance(
            handoff_chips, signal.code_phase(env.fe.time_of(start)), real'(cfg.len)
        ) > 0.5)
      $error(
          "%s: handoff chip %.3f at S0, the signal is at %.3f",
          what,
          handoff_chips,
          signal.code_phase(
              env.fe.time_of(start)
          )
      );
  endfunction

  // Level variance of the front-end quantizer for Gaussian noise, by numeric integration
  function real level_variance();
    real sigma = env.fe.noise_sigma;
    real total = 0.0;
    real dx = sigma / 200.0;
    for (int n = -2000; n < 2000; n++) begin
      real x = (real'(n) + 0.5) * dx;
      real density = $exp(
          -0.5 * x * x / (sigma * sigma)
      ) / (sigma * $sqrt(
          2.0 * 3.141592653589793
      ));
      real absolute = x < 0.0 ? -x : x;
      real level;
      if (env.fe.two_bit) level = absolute >= 2.0 ? 3.0 : 1.0;
      else begin
        int magnitude = int'($floor(absolute / 2.0));
        if (magnitude > 7) magnitude = 7;
        level = real'(2 * magnitude + 1);
      end
      total += level * level * density * dx;
    end
    return total;
  endfunction

  function real table_power();
    real total = 0.0;
    for (int i = 0; i < 32; i++)
    total += real'(env.model.store.cos_table[i] ** 2 + env.model.store.sin_table[i] ** 2);
    return total / 32.0;
  endfunction

  // Threshold at one standard deviation of a noise-only decimated sum
  task automatic set_snapshot_threshold(int decimation);
    int threshold = int'($sqrt(level_variance() * table_power() * real'(decimation)));
    env.write_reg(RegSnapThreshold, 32'(threshold));
  endtask

  // Lock is judged on the prompt power averaged over the last M dumps, in units of the
  // noise-only prompt power E0 = 2 n sigma_w^2 (n samples a dump, sigma_w^2 the variance of one
  // wiped component). Without a signal the mean is Gamma(M, 1/M), which exceeds 10 with
  // probability below 1e-10 at M = 3 and 1e-7 at M = 2. A tracked signal at 48 dB-Hz gives
  // about 1 + C/N0 T, which is 64 at T = 1 ms and 250 at 4 ms. A code error of half a chip at
  // the handoff, which a 5 Hz DLL removes only slowly, costs 6 dB and quantization about 2 dB
  // more, so the threshold is 10.
  function void check_prompt_power(int channel, int count, longint unsigned dump_samples,
                                   string what);
    real e0 = 2.0 * real'(dump_samples) * level_variance() * table_power();
    real mean = 0.0;
    int  n = env.dumps.exists(channel) ? env.dumps[channel].size() : 0;
    if (n < count) begin
      $error("%s: channel %0d has %0d dumps, expected at least %0d", what, channel, n, count);
      return;
    end
    for (int k = n - count; k < n; k++) mean += tap_power(env.dumps[channel][k], TAP_P) / e0;
    mean /= real'(count);
    $display("lock: %s channel %0d prompt power %.1f times the noise over %0d dumps", what,
             channel, mean, count);
    if (mean < 10.0)
      $error(
          "%s: channel %0d prompt power %.2f times the noise, 10 needed for lock",
          what,
          channel,
          mean
      );

  endfunction

  static function real absolute(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function void trk_from_acq_args(output bit [31:0] args[6], input int channel, int descriptor,
                                  int tag, int peak, int d1, int d2, int tcoh, int pll_bw,
                                  int fll_bw, int dll_bw);
    args = '{default: 0};
    args[0] = {20'd0, 1'b1, 3'(descriptor), 2'd0, 6'(channel)};
    args[1] = {3'd0, 5'(d2), 3'd0, 5'(d1), 16'd0};
    args[2] = {14'd0, 2'(peak), 16'(tag)};
    args[5] = common_word5(tcoh, pll_bw, fll_bw, dll_bw);
  endfunction

  // LATCH just after the start: the code phase before any loop update
  task automatic check_latched_phase(int channel, ppy_tb_signal signal, bit [511:0] trk_ack,
                                     string what);
    bit [31:0] args[6];
    bit [511:0] ack;
    int latches_before = env.latches.size();
    longint unsigned limit;
    while (env.fe.core_time < 1024 * (env.ack_start_block(
        trk_ack
    ) + 1) + 200)
      @(posedge env.fe_vif.clk);
    args = '{default: 0};
    args[0] = 32'(1) << channel;
    env.command(OP_LATCH, args, ACK_OK, ack, {what, " LATCH"});
    limit = env.cycle + 60_000;
    while (env.cycle < limit && env.latches.size() == latches_before) @(posedge env.core_vif.clk);
    if (env.latches.size() == latches_before) begin
      $error("%s: no LATCH record", what);
      return;
    end
    begin
      bit [511:0] latch = env.latches[$];
      bit [63:0] code = record_beat(latch, 3);
      real chips = real'(code[45:32]) + real'(code[31:0]) / TwoTo32;
      real truth = signal.code_phase(env.fe.time_of(record_time(latch)));
      $display("truth: %s latched chip %.3f at %0d, signal at %.3f", what, chips, record_time(latch
               ), truth);
      if (cyclic_distance(chips, truth, real'(signal.code.size())) > 0.5)
        $error("%s: latched chip %.3f, the signal is at %.3f", what, chips, truth);
    end
  endtask

  // An idle search pushed early in a block captures from the next block, which lets a test
  // place a code-phase window before S0 is known
  task automatic align_to_block(output longint unsigned start);
    env.wait_block_offset(32, 320);
    start = 1024 * (env.fe.core_time / 1024 + 1);
    aligned_start = start;
  endtask

  function int chip_at(ppy_tb_signal signal, longint unsigned start);
    return int'($floor(signal.code_phase(env.fe.time_of(start))));
  endfunction

  function bit [31:0] doppler_word(real hz);
    return hz_to_word(hz);
  endfunction

  // A front-end reset leaves a gap block, which empties the result table and the snapshot
  task automatic front_end_reset();
    env.pulse_fe_reset(10 + rng.below(30));
    front_end_resets++;
    table_entries.delete();
    search.snap_valid = 0;
  endtask

  task automatic expect_snapshot_valid(bit valid, string what);
    bit [31:0] data;
    env.read_reg(RegStatus, data);
    if (data[3] !== valid)
      $error("%s: STATUS.SNAPSHOT_VALID is %0b, expected %0b", what, data[3], valid);
  endtask

  task automatic setup_search_bands();
    setup_bands();
    env.set_descriptor(DescL1ca, 40, MOD_BPSK, 0, L1ChipRate, L1caIf, L1Carrier);
    env.set_descriptor(DescEmpty, 0, MOD_BPSK, 0, L1ChipRate, 0.0, L1Carrier);
    env.set_descriptor(DescL1Narrow, 10, MOD_BPSK, 0, L1ChipRate, 0.0, L1Carrier);
  endtask

  virtual function void after_finish();
    $display(
        "search: %0d search records, %0d REC_ACQ checked against the model, %0d handoffs checked bit-exactly through the channel model, %0d not",
        search_records, acq_checked, handoffs_exact, handoffs_unchecked);
    foreach (launches[id])
    if (!launches[id].acked)
      $error("ACQ tag %0d (cmd %0d) never acknowledged", launches[id].cfg.tag, id);
    else if (env.ack_status(launches[id].ack) == ACK_OK && !launches[id].have_record)
      $error("ACQ tag %0d acknowledged OK and no REC_ACQ", launches[id].cfg.tag);
  endfunction
endclass

// DR-2: 1,023-chip BPSK at an IF on a null of the decimator, fold 1, then TRK from the result
class ppy_tb_test_acq_bpsk extends ppy_tb_search_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 8_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit [31:0] args[6];
    bit [31:0] data;
    bit [511:0] ack;
    ppy_tb_signal signal;
    int id;
    int channel = rng.below(env.num_channels);
    real doppler = real'(rng.range(-1400, 1400));
    start_search_reader();
    setup_search_bands();
    env.set_ctrl(0, 1);
    env.write_reg(RegIrqMask, 32'h7f);
    random_code(code, 1023);
    env.load_code(11, code);
    signal = make_signal(
        code,
        MOD_BPSK,
        L1ChipRate,
        L1Carrier,
        L1caIf,
        doppler,
        48.0,
        env.fe.core_time + 64'(rng.below(
            40920))
    );
    env.fe.signals.push_back(signal);
    set_snapshot_threshold(20);

    // 3 bins of 500 Hz around the signal, every phase at 2 samples a chip
    acq_args(args, 1, DescL1ca, 11, 1, 0, 1023, 1, 1,
             doppler_word(500.0 * $floor(doppler / 500.0 + 0.5) - 500.0), doppler_word(500.0), 3);
    acq(args, ACK_OK, "ACQ 1,023 chips spc 2", id);
    wait_acq_record(id, "ACQ 1,023 chips spc 2");
    check_acq_truth(launches[id], signal, "BPSK fold 1", 1);
    expect_snapshot_valid(1, "after a capture");
    env.read_reg(RegIrqStatus, data);
    if (!data[5]) $error("IRQ_STATUS.ACQ_DONE clear after a REC_ACQ");

    // Handoff. Lock after a handoff on this descriptor is checked by acq_bin_edge and
    // acq_handoff_spc1, so the channel is only latched here.
    trk_from_acq_args(args, channel, DescL1ca, 1, 0, 4, 8, 1, 120, 40, 40);
    env.command(OP_TRK, args, ACK_OK, ack, "TRK from tag 1 peak 0");
    check_latched_phase(channel, signal, ack, "BPSK handoff");
  endtask
endclass

// DR-3: E1-like BOC(1,1) in sideband mode at spc 4, folded. Four codes share one snapshot, each
// with its phase in another quarter, and each is searched with the snapshot reused. Fold 4 runs
// the E1-C length of 4,092 chips, the one search of a code that spans two code slots. Fold 2
// runs a 1,024-chip code, whose 1 ms snapshot takes a quarter of the capture and pass time and
// goes through the same unfolding and handoff.
class ppy_tb_test_acq_fold extends ppy_tb_search_test;
  int fold_code;
  int len;

  function new(ppy_tb_env test_env, int fold_selector, int code_length);
    super.new(test_env);
    fold_code = fold_selector;
    len = code_length;
  endfunction

  virtual function longint unsigned cycle_budget();
    return 6_000_000;
  endfunction

  task automatic body();
    bit codes[4][];
    ppy_tb_signal signals[4];
    bit [31:0] args[6];
    bit [511:0] acks[4];
    int ids[4];
    real dopplers[4];
    int fold = 1 << fold_code;
    int folded_chips = len / fold;
    int quarter = len / 4;
    real step_hz = 125.0;
    longint unsigned now;
    start_search_reader();
    setup_search_bands();
    env.set_ctrl(1, 1);
    for (int q = 0; q < 4; q++) begin
      random_code(codes[q], len);
      env.load_code(30 + 2 * q, codes[q]);
    end

    // Code epoch placed so the phase at the capture lies in quarter q
    now = env.fe.core_time;
    for (int q = 0; q < 4; q++) begin
      longint unsigned capture_guess = 1024 * (now / 1024 + 6);
      real chips = real'(q * quarter) + 40.0 + real'(rng.below(quarter - 80));
      longint unsigned epoch = capture_guess + 64'(int'((real'(len) - chips) * 40.0));
      dopplers[q] = real'(rng.range(-2000, 2000));
      signals[q] =
          make_signal(codes[q], MOD_BOC11, L1ChipRate, L1Carrier, -2.3e6, dopplers[q], 47.0, epoch);
      env.fe.signals.push_back(signals[q]);
    end
    set_snapshot_threshold(10);

    // First ACQ captures, the others reuse; each window is 8 chips around the folded phase
    while (env.fe.core_time < 1024 * (now / 1024 + 5) + 32) @(posedge env.fe_vif.clk);
    for (int q = 0; q < 4; q++) begin
      longint unsigned start = q == 0 ? 1024 * (now / 1024 + 6) : record_time(
          launches[ids[0]].record
      );
      int folded = chip_at(signals[q], start) % folded_chips;
      int window_start = (folded - 4 + folded_chips) % folded_chips;
      real first_hz = step_hz * $floor(dopplers[q] / step_hz + 0.5) - step_hz;
      acq_args(args, 100 + q, DescE1, 30 + 2 * q, 2, fold_code, len, 1, 1, doppler_word(first_hz),
               doppler_word(step_hz), 3, 1, q != 0, 1, window_start, 8);
      acq(args, ACK_OK, $sformatf("ACQ quarter %0d", q), ids[q]);
      wait_acq_record(ids[q], $sformatf("ACQ quarter %0d", q));
      if (q == 0 && record_time(launches[ids[0]].record) != start)
        $display(
            "search: capture started at %0d, the window was placed for %0d",
            record_time(
                launches[ids[0]].record
            ),
            start
        );
      check_acq_truth(launches[ids[q]], signals[q], $sformatf("fold %0d quarter %0d", fold, q));
    end

    // Handoff of all four. A dump-based lock check would need two more 4 ms periods (about
    // four minutes of simulation), so the start phase is checked by LATCH instead, against a
    // fold error of at least a quarter of the code. Lock after a handoff is checked on 1 ms codes.
    for (int q = 0; q < 4 && q < env.num_channels; q++) begin
      trk_from_acq_args(args, q, DescE1, 100 + q, 0, 4, 8, 1, 80, 0, 40);
      env.command(OP_TRK, args, ACK_OK, acks[q], $sformatf("TRK from quarter %0d", q));
    end
    for (int q = 0; q < 4 && q < env.num_channels; q++)
      check_latched_phase(q, signals[q], acks[q], $sformatf("fold %0d quarter %0d", fold, q));
  endtask
endclass

// DR-5: Doppler half a step off a bin centre
class ppy_tb_test_acq_bin_edge extends ppy_tb_search_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 8_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit [31:0] args[6];
    bit [511:0] ack;
    ppy_tb_signal signal;
    int id;
    int channel = rng.below(env.num_channels);
    real step_hz = 500.0;
    real first_hz = -1000.0 + 250.0 * real'(rng.range(-2, 2));
    real doppler = first_hz + 1.5 * step_hz;
    longint unsigned capture_guess;
    int folded;
    start_search_reader();
    setup_search_bands();
    env.set_ctrl(0, 1);
    random_code(code, 1023);
    env.load_code(12, code);
    signal = make_signal(
        code,
        MOD_BPSK,
        L1ChipRate,
        L1Carrier,
        L1caIf,
        doppler,
        46.0,
        env.fe.core_time + 64'(rng.below(
            40920))
    );
    env.fe.signals.push_back(signal);
    set_snapshot_threshold(20);

    // 16-chip window around the phase expected at the capture, four bins, 1 ms
    align_to_block(capture_guess);
    folded = chip_at(signal, capture_guess);
    acq_args(args, 5, DescL1ca, 12, 1, 0, 1023, 1, 1, doppler_word(first_hz), doppler_word(step_hz),
             4, 0, 0, 1, (folded - 8 + 1023) % 1023, 16);
    acq(args, ACK_OK, "ACQ at a bin edge", id);
    wait_acq_record(id, "ACQ at a bin edge");
    check_acq_truth(launches[id], signal, "bin edge", 1);

    trk_from_acq_args(args, channel, DescL1ca, 5, 0, 4, 8, 1, 120, 40, 40);
    env.command(OP_TRK, args, ACK_OK, ack, "TRK from tag 5 peak 0");
    check_latched_phase(channel, signal, ack, "bin-edge handoff");
    wait_dumps(channel, 4, 4_000_000);
    check_prompt_power(channel, 3, 1023 * 40, "bin edge");
  endtask
endclass

// DR-1: TRK from_acq before and after the result record, and tags that left the table
class ppy_tb_test_acq_tag extends ppy_tb_search_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 6_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit [31:0] args[6];
    bit [511:0] ack;
    bit [511:0] newest_ack;
    ppy_tb_signal signal;
    int id;
    int reuse_ids[5];
    int channel = rng.below(env.num_channels);
    longint unsigned capture_guess;
    int folded;
    start_search_reader();
    setup_search_bands();
    env.set_ctrl(0, 1);
    random_code(code, 1023);
    env.load_code(13, code);
    signal = make_signal(
        code,
        MOD_BPSK,
        L1ChipRate,
        L1Carrier,
        L1caIf,
        300.0,
        48.0,
        env.fe.core_time + 64'(rng.below(
            40920))
    );
    env.fe.signals.push_back(signal);
    set_snapshot_threshold(20);

    align_to_block(capture_guess);
    folded = chip_at(signal, capture_guess);
    acq_args(args, 7, DescL1ca, 13, 1, 0, 1023, 1, 1, doppler_word(-250.0), doppler_word(500.0), 3,
             0, 0, 1, (folded - 8 + 1023) % 1023, 16);
    push_acq(args, id);

    // Before the result: not found, whatever the search is doing
    trk_from_acq_args(args, channel, DescL1ca, 7, 0, 4, 8, 1, 120, 40, 40);
    env.command(OP_TRK, args, ACK_TAG_NOT_FOUND, ack, "TRK before the result");
    wait_acq_ack(id, ACK_OK, "ACQ tag 7");
    wait_acq_record(id, "ACQ tag 7");
    check_acq_truth(launches[id], signal, "tag 7");

    // A tag never used, and a peak index of a valid tag past the valid peaks
    trk_from_acq_args(args, channel, DescL1ca, 77, 0, 4, 8, 1, 120, 40, 40);
    env.command(OP_TRK, args, ACK_TAG_NOT_FOUND, ack, "TRK with an unknown tag");
    for (int p = 0; p < 4; p++)
      if (!launches[id].result.peaks[p].valid) begin
        trk_from_acq_args(args, channel, DescL1ca, 7, p, 4, 8, 1, 120, 40, 40);
        env.command(OP_TRK, args, ACK_TAG_NOT_FOUND, ack, "TRK of an invalid peak");
        break;
      end

    // The descriptor must be the one the ACQ used
    trk_from_acq_args(args, channel, DescL1Narrow, 7, 0, 4, 8, 1, 120, 40, 40);
    env.command(OP_TRK, args, ACK_BAD_DESCRIPTOR, ack, "TRK from tag 7 with another descriptor");

    // After the result: accepted
    trk_from_acq_args(args, channel, DescL1ca, 7, 0, 4, 8, 1, 120, 40, 40);
    env.command(OP_TRK, args, ACK_OK, ack, "TRK after the result");
    check_latched_phase(channel, signal, ack, "tag 7 handoff");

    // Four more results on the same snapshot push tag 7 out of the table
    for (int n = 0; n < 4; n++) begin
      acq_args(args, 8 + n, DescL1ca, 13, 1, 0, 1023, 1, 1, doppler_word(-250.0), doppler_word(500.0
               ), 1, 0, 1, 1, (folded - 2 + 2 * n + 1023) % 1023, 8);
      acq(args, ACK_OK, $sformatf("ACQ tag %0d with reuse", 8 + n), reuse_ids[n]);
      wait_acq_record(reuse_ids[n], $sformatf("ACQ tag %0d", 8 + n));
    end
    trk_from_acq_args(args, (channel + 1) % env.num_channels, DescL1ca, 7, 0, 4, 8, 1, 120, 40, 40);
    env.command(OP_TRK, args, ACK_TAG_NOT_FOUND, ack, "TRK of a tag pushed out of the table");
    trk_from_acq_args(args, (channel + 1) % env.num_channels, DescL1ca, 11, 0, 4, 8, 1, 120, 40,
                      40);
    env.command(OP_TRK, args, ACK_OK, newest_ack, "TRK of the newest tag");

    // A second result under tag 8 hides the first
    acq_args(args, 8, DescL1ca, 13, 1, 0, 1023, 1, 1, doppler_word(250.0), doppler_word(500.0), 1,
             0, 1, 1, (folded - 6 + 1023) % 1023, 12);
    acq(args, ACK_OK, "second ACQ with tag 8", reuse_ids[4]);
    wait_acq_record(reuse_ids[4], "second ACQ with tag 8");
    trk_from_acq_args(args, (channel + 2) % env.num_channels, DescL1ca, 8, 0, 4, 8, 1, 120, 40, 40);
    env.command(OP_TRK, args, ACK_OK, ack, "TRK from the newer tag 8");

    // Both channels are latched before their first loop update, where the model checks the code
    // state against the result each TRK named. Tag 11 searched a window off the signal, so only
    // the newer tag 8 is also checked against the signal. Lock after a handoff is checked by
    // acq_bin_edge and acq_handoff_spc1.
    latch_for_model((channel + 1) % env.num_channels, newest_ack, "newest tag handoff");
    check_latched_phase((channel + 2) % env.num_channels, signal, ack, "newer tag 8 handoff");
  endtask

  // LATCH in the block after the start, checked by the channel model alone
  task automatic latch_for_model(int channel, bit [511:0] trk_ack, string what);
    bit [31:0] args[6];
    bit [511:0] ack;
    int latches_before = env.latches.size();
    longint unsigned limit;
    while (env.fe.core_time < 1024 * (env.ack_start_block(trk_ack) + 1) + 200)
      @(posedge env.fe_vif.clk);
    args = '{default: 0};
    args[0] = 32'(1) << channel;
    env.command(OP_LATCH, args, ACK_OK, ack, {what, " LATCH"});
    limit = env.cycle + 60_000;
    while (env.cycle < limit && env.latches.size() == latches_before) @(posedge env.core_vif.clk);
    if (env.latches.size() == latches_before) $error("%s: no LATCH record", what);
  endtask
endclass

// DR-6: more ACQs than the queue holds, with a TRK and an ABORT behind them
class ppy_tb_test_acq_burst extends ppy_tb_search_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 4_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit [31:0] args[6];
    bit [511:0] ack;
    bit [511:0] trk_ack;
    bit [31:0] data;
    ppy_tb_signal signal;
    int ids[8];
    int trk_id, abort_id, reuse_id;
    longint unsigned start;
    int accepted = 0;
    int busy = 0;
    start_search_reader();
    setup_search_bands();
    env.set_ctrl(0, 1);
    random_code(code, 1023);
    env.load_code(14, code);
    signal = make_signal(
        code,
        MOD_BPSK,
        L1ChipRate,
        L1Carrier,
        L1caIf,
        0.0,
        48.0,
        env.fe.core_time + 64'(rng.below(
            40920))
    );
    env.fe.signals.push_back(signal);
    set_snapshot_threshold(20);

    // Each search captures 4 ms, so the first is still capturing when the ABORT arrives
    for (int n = 0; n < 8; n++) begin
      acq_args(args, 20 + n, DescL1ca, 14, 0, 0, 1023, 4, 1, doppler_word(-500.0), doppler_word(
               500.0), 3);
      push_acq(args, ids[n]);
    end
    args = '{default: 0};
    env.trk_args(args, 0, DescFixed, short_signal(code, env.fe.core_time + 4000, 0.0), 14, 2, 4, 1,
                 120, 40, 8, env.fe.core_time - 1);
    env.push(OP_TRK, args, trk_id);
    args = '{default: 0};
    env.push(OP_ABORT, args, abort_id);

    env.wait_ack(trk_id, trk_ack);
    env.wait_ack(abort_id, ack);
    if (env.ack_status(trk_ack) != ACK_OK)
      $error("TRK behind the burst: %s", status_name(env.ack_status(trk_ack)));
    else env.running[0] = 1;
    foreach (ids[n]) begin
      bit [511:0] acq_ack;
      env.wait_ack(ids[n], acq_ack, 500_000);
    end

    // One search running and four queued, the rest busy
    foreach (ids[n]) begin
      int status = launches[ids[n]].acked ? env.ack_status(launches[ids[n]].ack) : -1;
      if (status == ACK_BUSY) busy++;
      else accepted++;
      if (n < 5 && status != ACK_ABORTED)
        $error(
            "ACQ %0d of the burst: %s, expected ABORTED (one capturing and four queued)",
            n,
            status < 0 ? "no ACK" : status_name(
                status
            )
        );
      if (n >= 5 && status != ACK_BUSY)
        $error(
            "ACQ %0d of the burst: %s, expected BUSY",
            n,
            status < 0 ? "no ACK" : status_name(
                status
            )
        );
    end
    $display("burst: %0d ACQs held, %0d busy", accepted, busy);
    env.read_reg(RegIrqStatus, data);
    if (!data[IrqCmdRejected]) $error("IRQ_STATUS.CMD_REJECTED clear after BUSY and ABORTED ACQs");

    // The TRK did not wait for the capture
    start = launches[ids[0]].push_time;
    if (record_time(trk_ack) > start + 4 * 40920)
      $error(
          "TRK behind the burst acknowledged at %0d, after the first capture could end",
          record_time(
              trk_ack
          )
      );

    // ABORT first, then the queued ACQs in order, then the capturing one
    if (launches[ids[0]].acked && launches[ids[4]].acked) begin
      int unsigned abort_seq = record_seq(ack);
      int unsigned previous = abort_seq;
      for (int n = 1; n <= 4; n++) begin
        int unsigned seq = record_seq(launches[ids[n]].ack);
        if (seq <= previous)
          $error("ABORTED ACK of queued ACQ %0d has sequence %0d, not after %0d", n, seq, previous);
        previous = seq;
      end
      if (record_seq(launches[ids[0]].ack) <= previous)
        $error(
            "ABORTED ACK of the capturing ACQ has sequence %0d, not after the queued ones",
            record_seq(
                launches[ids[0]].ack
            )
        );
    end

    // The capture had started, so the snapshot is gone
    expect_snapshot_valid(0, "after ABORT during capture");
    acq_args(args, 29, DescL1ca, 14, 0, 0, 1023, 4, 1, doppler_word(-500.0), doppler_word(500.0), 3,
             0, 1);
    acq(args, ACK_BAD_STATE, "ACQ with reuse after the ABORT", reuse_id);
    env.core_cycles(20_000);
  endtask
endclass

// DR-9: front-end reset in the middle of a capture
class ppy_tb_test_acq_fe_reset extends ppy_tb_search_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 6_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit [31:0] args[6];
    ppy_tb_signal signal;
    int id, reuse_id, fresh_id, passes_id;
    bit [511:0] ack;
    longint unsigned capture_guess;
    int folded;
    start_search_reader();
    setup_search_bands();
    env.set_ctrl(0, 1);
    random_code(code, 1023);
    env.load_code(15, code);
    signal = make_signal(
        code,
        MOD_BPSK,
        L1ChipRate,
        L1Carrier,
        L1caIf,
        -700.0,
        48.0,
        env.fe.core_time + 64'(rng.below(
            40920))
    );
    env.fe.signals.push_back(signal);
    set_snapshot_threshold(20);

    // 1 ms capture, reset about half way
    acq_args(args, 30, DescL1ca, 15, 1, 0, 1023, 1, 1, doppler_word(-1000.0), doppler_word(500.0),
             3);
    push_acq(args, id);
    env.wait_samples(20460 + rng.below(10000));
    front_end_reset();
    wait_acq_ack(id, ACK_CAPTURE_ERROR, "ACQ with a front-end reset in its capture");
    env.core_cycles(100);
    expect_snapshot_valid(0, "after the capture error");

    acq_args(args, 31, DescL1ca, 15, 1, 0, 1023, 1, 1, doppler_word(-1000.0), doppler_word(500.0),
             3, 0, 1);
    acq(args, ACK_BAD_STATE, "ACQ with reuse after the capture error", reuse_id);

    // A fresh capture works, checked against the model and the signal
    align_to_block(capture_guess);
    folded = chip_at(signal, capture_guess);
    acq_args(args, 32, DescL1ca, 15, 1, 0, 1023, 1, 1, doppler_word(-1000.0), doppler_word(500.0),
             3, 0, 0, 1, (folded - 8 + 1023) % 1023, 16);
    acq(args, ACK_OK, "fresh ACQ after the reset", fresh_id);
    wait_acq_record(fresh_id, "fresh ACQ after the reset");
    check_acq_truth(launches[fresh_id], signal, "after the front-end reset");
    expect_snapshot_valid(1, "after the fresh capture");

    // A front-end reset leaves a gap block, which ends a search in its passes with the gap flag
    // and takes the snapshot and the result table with it. The search reuses the fresh snapshot,
    // so its passes start at once.
    acq_args(args, 33, DescL1ca, 15, 1, 0, 1023, 1, 1, doppler_word(-3000.0), doppler_word(250.0),
             24, 0, 1);
    acq(args, ACK_OK, "ACQ with a front-end reset in its passes", passes_id);
    env.core_cycles(30_000);
    front_end_reset();
    wait_acq_record(passes_id, "ACQ with a front-end reset in its passes", 400_000);
    if (launches[passes_id].have_record) begin
      int flags = record_flags(launches[passes_id].record);
      if (!flags[FLAG_TRUNCATED] || !flags[FLAG_GAP])
        $error(
            "REC_ACQ of the search stopped by the gap: flags %h, truncated and gap expected", flags
        );
    end
    expect_snapshot_valid(0, "after the gap");
    trk_from_acq_args(args, 0, DescL1ca, 32, 0, 4, 8, 1, 120, 40, 40);
    env.command(OP_TRK, args, ACK_TAG_NOT_FOUND, ack, "TRK from a result before the gap");
  endtask
endclass

// ABORT while a new capture overwrites a valid snapshot, and ABORT during the passes. As in
// acq_fe_reset the searches use the 10.23 Mcps descriptor to keep the captures short.
class ppy_tb_test_acq_abort_capture extends ppy_tb_search_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 8_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit [31:0] args[6];
    bit [511:0] ack;
    ppy_tb_signal signal;
    int first_id, second_id, reuse_id, passes_id;
    int channel = rng.below(env.num_channels);
    longint unsigned capture_guess;
    int folded;
    start_search_reader();
    setup_search_bands();
    env.set_ctrl(0, 1);
    random_code(code, 1023);
    env.load_code(16, code);
    signal = make_signal(code, MOD_BPSK, L5ChipRate, 0.0, 0.7e6, 900.0, 58.0,
                         env.fe.core_time + 64'(rng.below(4092)));
    env.fe.signals.push_back(signal);
    set_snapshot_threshold(2);

    // A valid snapshot and result first
    align_to_block(capture_guess);
    folded = chip_at(signal, capture_guess);
    acq_args(args, 40, DescFixed, 16, 1, 0, 1023, 2, 1, doppler_word(500.0), doppler_word(500.0), 3,
             0, 0, 1, (folded - 8 + 1023) % 1023, 16);
    acq(args, ACK_OK, "first ACQ", first_id);
    wait_acq_record(first_id, "first ACQ");
    expect_snapshot_valid(1, "after the first capture");

    // A second capture overwrites it and is aborted part way, at least a block into its 8,184
    // samples
    acq_args(args, 41, DescFixed, 16, 1, 0, 1023, 2, 1, doppler_word(500.0), doppler_word(500.0),
             3);
    push_acq(args, second_id);
    env.wait_samples(2048 + rng.below(4000));
    args = '{default: 0};
    env.command(OP_ABORT, args, ACK_OK, ack, "ABORT during the overwrite");
    wait_acq_ack(second_id, ACK_ABORTED, "ACQ aborted in its capture");
    expect_snapshot_valid(0, "after ABORT during the overwrite");
    acq_args(args, 42, DescFixed, 16, 1, 0, 1023, 2, 1, doppler_word(500.0), doppler_word(500.0), 3,
             0, 1);
    acq(args, ACK_BAD_STATE, "ACQ with reuse after the ABORT", reuse_id);

    // The earlier result is still in the table
    trk_from_acq_args(args, channel, DescFixed, 40, 0, 4, 8, 1, 120, 40, 40);
    env.command(OP_TRK, args, ACK_OK, ack, "TRK from the result before the ABORT");

    // ABORT after the capture ended: a truncated record that leaves no result
    acq_args(args, 43, DescFixed, 16, 1, 0, 1023, 1, 1, doppler_word(-3000.0), doppler_word(250.0),
             24);
    acq(args, ACK_OK, "ACQ stopped in its passes", passes_id);
    env.core_cycles(50_000);
    args = '{default: 0};
    env.write_reg(RegIrqStatus, 32'h20);
    env.command(OP_ABORT, args, ACK_OK, ack, "ABORT during the passes");
    wait_acq_record(passes_id, "ACQ stopped in its passes", 200_000);
    if (launches[passes_id].have_record) begin
      int flags = record_flags(launches[passes_id].record);
      bit [31:0] irq_status;
      if (!flags[FLAG_TRUNCATED])
        $error("REC_ACQ of the ACQ stopped in its passes is not truncated");
      env.read_reg(RegIrqStatus, irq_status);
      if (!irq_status[5])
        $error("IRQ_STATUS.ACQ_DONE clear after the REC_ACQ of an aborted search");
    end
    trk_from_acq_args(args, (channel + 1) % env.num_channels, DescFixed, 43, 0, 4, 8, 1, 120, 40,
                      40);
    env.command(OP_TRK, args, ACK_TAG_NOT_FOUND, ack, "TRK from the truncated search");
  endtask
endclass

// Every ACQ field check with its status, then a search through a window that wraps
class ppy_tb_test_acq_fields extends ppy_tb_search_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 5_000_000;
  endfunction


  task automatic body();
    bit code[];
    bit [31:0] args[6];
    bit [31:0] base[6];
    bit [511:0] ack;
    ppy_tb_signal signal;
    int id;
    int tag = 50;
    int window_start;
    longint unsigned capture_guess;
    start_search_reader();
    setup_search_bands();
    env.set_ctrl(0, 1);
    random_code(code, 1023);
    env.load_code(17, code);
    signal = make_signal(code, MOD_BPSK, L5ChipRate, 0.0, 0.7e6, -200.0, 58.0,
                         env.fe.core_time + 64'(rng.below(4092)));
    env.fe.signals.push_back(signal);
    set_snapshot_threshold(2);

    // A valid base that each case breaks in one field. It names the 10.23 Mcps descriptor, whose
    // 0.1 ms code period keeps the captures short.
    acq_args(base, 0, DescFixed, 17, 1, 0, 1023, 1, 1, doppler_word(-500.0), doppler_word(500.0),
             3);

    // Descriptor
    args = base;
    args[0][18:16] = DescEmpty;
    args[0][15:0] = tag++;
    reject(args, "samples per chip 0");
    args = base;
    args[0][18:16] = DescL1Narrow;
    args[0][29:28] = 2;
    args[0][15:0] = tag++;
    reject(args, "samples per chip not a multiple of spc");
    args = base;
    args[0][18:16] = DescEmpty;
    args[1][13:0] = 0;
    args[0][15:0] = tag++;
    reject(args, "descriptor and code both bad, descriptor first");

    // Code
    args = base;
    args[1][13:0] = 0;
    args[0][15:0] = tag++;
    reject(args, "length 0");
    args = base;
    args[0][27:20] = 255;
    args[1][13:0] = 2049;
    args[0][15:0] = tag++;
    reject(args, "code past the end of the table");

    // Search fields
    args = base;
    args[0][31:30] = 3;
    args[0][15:0] = tag++;
    reject(args, "fold code 3");
    args = base;
    args[0][31:30] = 1;
    args[0][15:0] = tag++;
    reject(args, "fold 2 of an odd length");
    args = base;
    args[4][7:0] = 0;
    args[0][15:0] = tag++;
    reject(args, "no bin_count");
    args = base;
    args[1][23:16] = 0;
    args[0][15:0] = tag++;
    reject(args, "nnc 0");
    args = base;
    args[4][8] = 1;
    args[0][15:0] = tag++;
    reject(args, "sideband at spc 2");
    args = base;
    args[4][10] = 1;
    args[5] = {2'd0, 14'd10, 2'd0, 14'd1023};
    args[0][15:0] = tag++;
    reject(args, "window start at len");
    args = base;
    args[4][10] = 1;
    args[5] = {2'd0, 14'd0, 2'd0, 14'd100};
    args[0][15:0] = tag++;
    reject(args, "window length 0");
    args = base;
    args[0][31:30] = 2;
    args[1][13:0] = 1020;
    args[4][10] = 1;
    args[5] = {2'd0, 14'd256, 2'd0, 14'd0};
    args[0][15:0] = tag++;
    reject(args, "window longer than len / fold");
    args = base;
    args[4][7:0] = 0;
    args[1][31:24] = 0;
    args[0][15:0] = tag++;
    reject(args, "bin_count and tcoh both bad, bin_count first");

    // Coherent length
    args = base;
    args[1][31:24] = 0;
    args[0][15:0] = tag++;
    reject(args, "tcoh 0");
    args = base;
    args[1][13:0] = (env.num_lanes + 63) / 2;
    args[0][15:0] = tag++;
    reject(args, "T one below NL + 64");

    // Snapshot size
    args = base;
    args[1][23:16] = 129;
    args[0][15:0] = tag++;
    reject(args, "N above 262,144");

    // T exactly NL + 64 is accepted and runs
    args = base;
    args[0][29:28] = 0;
    args[1][13:0] = (env.num_lanes + 64);
    args[1][31:24] = 1;
    args[1][23:16] = 1;
    args[4][7:0] = 1;
    args[0][15:0] = tag++;
    acq(args, ACK_OK, "T exactly NL + 64", id);
    wait_acq_record(id, "T exactly NL + 64");

    // ABORT with nothing to stop
    args = '{default: 0};
    env.command(OP_ABORT, args, ACK_OK, ack, "ABORT with the search idle");

    // Window from near the end of the code, wrapping to its start
    align_to_block(capture_guess);
    window_start = (chip_at(signal, capture_guess) + 1023 - 10) % 1023;
    args = base;
    args[4][10] = 1;
    args[5] = {2'd0, 14'd20, 2'd0, 14'(window_start)};
    args[0][15:0] = tag++;
    acq(args, ACK_OK, "ACQ through a window", id);
    wait_acq_record(id, "ACQ through a window");
    check_acq_truth(launches[id], signal, "window");
    args = base;
    args[4][10] = 1;
    args[4][9] = 1;
    args[5] = {2'd0, 14'd20, 2'd0, 14'd1013};
    args[0][15:0] = tag++;
    acq(args, ACK_OK, "ACQ through a window across the wrap, reused", id);
    wait_acq_record(id, "ACQ through a window across the wrap");

    // Reuse needs the same D and N
    args = base;
    args[4][9] = 1;
    args[1][23:16] = 2;
    args[0][15:0] = tag++;
    acq(args, ACK_BAD_STATE, "reuse with another N", id);
    args = base;
    args[4][9] = 1;
    args[0][29:28] = 0;
    args[1][13:0] = 1023;
    args[1][31:24] = 2;
    args[0][15:0] = tag++;
    acq(args, ACK_BAD_STATE, "reuse with another D and the same N", id);

    // A reuse queued behind a capture takes the new snapshot when it starts
    begin
      int capture_id, reuse_id;
      args = base;
      args[4][10] = 1;
      args[5] = {2'd0, 14'd8, 2'd0, 14'd500};
      args[0][15:0] = tag++;
      push_acq(args, capture_id);
      args[4][9] = 1;
      args[5] = {2'd0, 14'd8, 2'd0, 14'd600};
      args[0][15:0] = tag++;
      push_acq(args, reuse_id);
      wait_acq_ack(capture_id, ACK_OK, "capture ahead of a queued reuse");
      wait_acq_ack(reuse_id, ACK_OK, "reuse queued behind a capture");
      wait_acq_record(reuse_id, "reuse queued behind a capture");
      if (launches[capture_id].have_record && launches[reuse_id].have_record && record_time(
              launches[reuse_id].record
          ) != record_time(
              launches[capture_id].record
          ))
        $error(
            "queued reuse searched the snapshot from %0d, the capture ahead of it was from %0d",
            record_time(
                launches[reuse_id].record
            ),
            record_time(
                launches[capture_id].record
            )
        );
    end
  endtask
endclass

// Handoff at 1 sample a chip with the signal 0.3 chip into a chip at S0, where the best lane
// alone is 0.3 chip off and the code refinement has to move it towards the signal
class ppy_tb_test_acq_handoff_spc1 extends ppy_tb_search_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 8_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit [31:0] args[6];
    bit [511:0] ack;
    ppy_tb_signal signal;
    int id;
    int channel = rng.below(env.num_channels);
    int chip = 100 + rng.below(800);
    longint unsigned capture_guess;
    start_search_reader();
    setup_search_bands();
    env.set_ctrl(0, 1);
    random_code(code, 1023);
    env.load_code(18, code);
    set_snapshot_threshold(40);

    align_to_block(capture_guess);
    signal = make_signal(
        code,
        MOD_BPSK,
        L1ChipRate,
        L1Carrier,
        L1caIf,
        0.0,
        48.0,
        capture_guess - 64'(40 * chip + 12)
    );
    env.fe.signals.push_back(signal);
    acq_args(args, 60, DescL1ca, 18, 0, 0, 1023, 1, 1, doppler_word(-500.0), doppler_word(500.0), 3,
             0, 0, 1, chip - 8, 16);
    acq(args, ACK_OK, "ACQ at 1 sample a chip", id);
    wait_acq_record(id, "ACQ at 1 sample a chip");
    check_acq_truth(launches[id], signal, "handoff at spc 1", 1);

    trk_from_acq_args(args, channel, DescL1ca, 60, 0, 4, 8, 1, 120, 40, 40);
    env.command(OP_TRK, args, ACK_OK, ack, "TRK from tag 60 peak 0");
    check_latched_phase(channel, signal, ack, "spc 1 handoff");
    wait_dumps(channel, 4, 4_000_000);
    check_prompt_power(channel, 3, 1023 * 40, "spc 1 handoff");
  endtask
endclass

// Handoff sweep over sub-lane code offsets. Eight codes share one snapshot, code q placed q/8 of
// a lane (plus a little jitter) past chip c at S0. Each is searched with the snapshot reused and
// handed to its own channel at once, because the result table holds only four tags. The refined
// handoff must land within a quarter chip of the generator's phase at S0, both in the model and
// in the channel's latched code phase. The signals are strong (60 dB-Hz, four noncoherent
// intervals) because at 53 dB-Hz the neighbouring cells of a peak at spc 1 are buried in noise
// and the refinement goes the wrong way often enough to reach 0.24 chip. At spc 2 one interval at
// 66 dB-Hz does as well from a quarter of the snapshot. At spc 1 it does not, because the other
// seven codes then leave their cross-correlation in the cells without the averaging over four
// intervals, which moved one handoff by 0.242 chip.
//
// With near_wrap every code sits within a chip before the end of its period, at 1,022 chips
// plus q/8, and the window runs on past chip 0. At spc 1 the correction back to S0 is 0.49
// chip, so the lane phase and the handoff cross the code wrap in either order. TRK allows a
// rate of at most len x 2^22, so the correction never reaches a whole code period and one wrap
// is the most a handoff can take.
class ppy_tb_test_acq_handoff_sweep extends ppy_tb_search_test;
  int spc_code;
  bit near_wrap;

  function new(ppy_tb_env test_env, int spc_selector, bit wrap = 0);
    super.new(test_env);
    spc_code = spc_selector;
    near_wrap = wrap;
  endfunction

  virtual function longint unsigned cycle_budget();
    return 12_000_000;
  endfunction

  task automatic body();
    localparam int Codes = 8;
    int nnc = spc_code == 0 ? 4 : 1;
    real cn0_dbhz = spc_code == 0 ? 60.0 : 66.0;
    bit codes[Codes][];
    ppy_tb_signal signals[Codes];
    bit [31:0] args[6];
    bit [511:0] acks[Codes];
    int ids[Codes];
    int chips[Codes];
    int spc = 1 << spc_code;
    int count = Codes < env.num_channels ? Codes : env.num_channels;
    real worst = 0.0;
    longint unsigned start;
    start_search_reader();
    setup_search_bands();
    env.set_ctrl(0, 1);
    for (int q = 0; q < count; q++) begin
      random_code(codes[q], 1023);
      env.load_code(40 + q, codes[q]);
    end
    set_snapshot_threshold(40 / spc);

    // Code q sits q/8 of a lane past chip c at S0, with c leaving room for a 16-chip window
    align_to_block(start);
    for (int q = 0; q < count; q++) begin
      real lanes = (real'(q) + 0.1 * rng.uniform()) / 8.0;
      chips[q] = near_wrap ? 1022 : 20 + rng.below(980);
      signals[q] = make_signal(codes[q], MOD_BPSK, L1ChipRate, L1Carrier, L1caIf,
                               real'(rng.range(-300, 300)), cn0_dbhz, start);
      signals[q].chips_at_zero += real'(chips[q]) + lanes / real'(spc);
      env.fe.signals.push_back(signals[q]);
    end

    for (int q = 0; q < count; q++) begin
      string what = $sformatf("spc %0d code %0d", spc, q);
      acq_args(args, 120 + q, DescL1ca, 40 + q, spc_code, 0, 1023, nnc, 1, doppler_word(-500.0),
               doppler_word(500.0), 3, 0, q != 0, 1, chips[q] - 8, 16);
      acq(args, ACK_OK, {"ACQ ", what}, ids[q]);
      wait_acq_record(ids[q], {"ACQ ", what});
      if (!launches[ids[q]].have_record) continue;
      if (q == 0 && record_time(launches[ids[0]].record) != start)
        $error("%s: capture started at %0d, the codes were placed for %0d", what,
               record_time(launches[ids[0]].record), start);
      check_acq_truth(launches[ids[q]], signals[q], what, 1);
      worst = max_real(worst, check_quarter_chip(launches[ids[q]], signals[q], what));
      trk_from_acq_args(args, q, DescL1ca, 120 + q, 0, 4, 8, 1, 120, 40, 40);
      env.command(OP_TRK, args, ACK_OK, acks[q], {"TRK from ", what});
    end
    for (int q = 0; q < count; q++) begin
      real error;
      check_latched_quarter(q, signals[q], acks[q], $sformatf("spc %0d code %0d", spc, q), error);
      worst = max_real(worst, error);
    end
    $display("sweep: spc %0d, largest handoff error %.3f chip over %0d codes", spc, worst, count);
  endtask

  static function real max_real(real a, real b);
    return a > b ? a : b;
  endfunction

  function real check_quarter_chip(ppy_tb_acq_launch launch, ppy_tb_signal signal, string what);
    ppy_tb_acq_peak peak = launch.result.peaks[0];
    real handoff = real'(peak.handoff_chip) + real'(peak.handoff_frac) / TwoTo32;
    real truth = signal.code_phase(env.fe.time_of(record_time(launch.record)));
    real error = cyclic_distance(handoff, truth, real'(launch.cfg.len));
    $display("sweep: %s handoff %.4f, signal %.4f, error %.3f chip, refinement %0d", what, handoff,
             truth, error, peak.code_refinement);
    if (error > 0.25)
      $error("%s: handoff chip %.4f at S0, the signal is at %.4f, %.3f chip off", what, handoff,
             truth, error);
    return error;
  endfunction

  // LATCH in the block after the start, before any loop update
  task automatic check_latched_quarter(int channel, ppy_tb_signal signal, bit [511:0] trk_ack,
                                       string what, output real error);
    bit [31:0] args[6];
    bit [511:0] ack;
    int latches_before = env.latches.size();
    longint unsigned limit;
    error = 0.0;
    if (trk_ack == '0) return;
    while (env.fe.core_time < 1024 * (env.ack_start_block(trk_ack) + 1) + 200)
      @(posedge env.fe_vif.clk);
    args = '{default: 0};
    args[0] = 32'(1) << channel;
    env.command(OP_LATCH, args, ACK_OK, ack, {what, " LATCH"});
    limit = env.cycle + 60_000;
    while (env.cycle < limit && env.latches.size() == latches_before) @(posedge env.core_vif.clk);
    if (env.latches.size() == latches_before) begin
      $error("%s: no LATCH record", what);
      return;
    end
    begin
      bit [511:0] latch = env.latches[$];
      bit [63:0] code = record_beat(latch, 3);
      real chips = real'(code[45:32]) + real'(code[31:0]) / TwoTo32;
      real truth = signal.code_phase(env.fe.time_of(record_time(latch)));
      error = cyclic_distance(chips, truth, real'(signal.code.size()));
      $display("sweep: %s latched chip %.4f, signal %.4f, error %.3f chip", what, chips, truth,
               error);
      if (error > 0.25) $error("%s: latched chip %.4f, the signal is at %.4f", what, chips, truth);
    end
  endtask
endclass

// spc code 3 names no spc, so the multiple-of-spc test of the descriptor cannot apply to it
// and the search-field check answers it with BAD_SEARCH
class ppy_tb_test_acq_spc_code3 extends ppy_tb_search_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  task automatic body();
    bit [31:0] args[6];
    start_search_reader();
    setup_search_bands();
    acq_args(args, 90, DescL1ca, 17, 3, 0, 1023, 1, 1, doppler_word(-500.0), doppler_word(500.0),
             3);
    reject(args, "spc code 3 with 40 samples a chip");
    acq_args(args, 91, DescE1, 17, 3, 0, 1023, 1, 1, doppler_word(-500.0), doppler_word(500.0), 3);
    reject(args, "spc code 3 with 40 samples a chip, BOC");
  endtask
endclass

// TRK from a tag whose newest result lacks the named peak while an older result of the same tag
// has it. The code is NL / 2 + 200 chips at 4 samples a chip and 2 samples a chip in the
// snapshot, so noise alone gives four peaks over two bins and one peak over a one-chip window.
class ppy_tb_test_acq_duplicate_tag extends ppy_tb_search_test;
  localparam int SamplesPerChip = 4;
  localparam int Slot = 21;
  localparam bit [31:0] ChipRate = 32'h4000_0000;
  localparam bit [31:0] CarrierRatio = 32'h002A_8E4C;
  localparam bit [31:0] FirstDoppler = -32'sd20000;
  localparam bit [31:0] DopplerStep = 32'd3000;

  int code_length;

  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 1_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit [31:0] args[6];
    bit [511:0] ack;
    int older, newer, other;
    int status = -1;
    int idle_channel = rng.below(env.num_channels);
    int run_channel = (idle_channel + 1 + rng.below(env.num_channels - 1)) % env.num_channels;
    code_length = env.num_lanes / 2 + 200;
    start_search_reader();
    env.set_ctrl(0, 1);

    // Descriptors 0 and 1 alike
    for (int d = 0; d < 2; d++) begin
      env.write_reg(16'(desc_addr(d, 0)), {22'd0, 2'(MOD_BPSK), 2'd0, 6'(SamplesPerChip)});
      env.write_reg(16'(desc_addr(d, 1)), ChipRate);
      env.write_reg(16'(desc_addr(d, 2)), 32'd0);
      env.write_reg(16'(desc_addr(d, 3)), CarrierRatio);
      env.write_reg(16'(desc_addr(d, 4)), 32'd0);
    end
    random_code(code, code_length);
    env.load_code(Slot, code);
    set_snapshot_threshold(SamplesPerChip / 2);

    // Tag 7 over the whole code, then tag 7 and tag 9 over one chip
    search_code(7, 2, 0, 0, "ACQ tag 7 over the code", older);
    search_code(7, 1, 1, 0, "ACQ tag 7 over one chip", newer);
    search_code(9, 1, 1, 0, "ACQ tag 9 over one chip", other);
    expect_peaks(older, 4'b1111, "older tag 7");
    expect_peaks(newer, 4'b0001, "newer tag 7");
    expect_peaks(other, 4'b0001, "tag 9");

    not_found(idle_channel, 0, 7, 2, "TRK tag 7 peak 2");
    not_found(idle_channel, 1, 7, 2, "TRK tag 7 peak 2 on descriptor 1");
    not_found(idle_channel, 0, 9, 2, "TRK tag 9 peak 2");

    // Peak 0 of the newer tag 7. The small build's code (232 chips, 928 samples) is shorter
    // than a block, so there the handoff must be rejected with BAD_RATE.
    trk_from_acq_args(args, run_channel, 0, 7, 0, 1, 2, 1, 120, 0, 40);
    status = handoff_status(args);
    if (code_length * SamplesPerChip < 1024 && status != ACK_BAD_RATE)
      $error("TRK tag 7 peak 0: the model gives %s for a %0d-chip code, BAD_RATE expected",
             status_name(status), code_length);
    env.command(OP_TRK, args, status, ack, "TRK tag 7 peak 0");

    // Two more results push the older tag 7 out of the table
    search_code(10, 1, 1, 1, "ACQ tag 10", other);
    search_code(11, 1, 1, 1, "ACQ tag 11", other);
    not_found(idle_channel, 0, 7, 2, "TRK tag 7 peak 2 after the older entry left");

    // No record of the named channel, and a STOP finds it idle
    env.wait_samples(8 * 1024);
    if (status == ACK_OK) begin
      wait_dumps(run_channel, 3, 400_000);
      if (!env.dumps.exists(run_channel) || env.dumps[run_channel].size() < 3)
        $error("channel %0d: fewer than 3 dumps after the TRK from tag 7 peak 0", run_channel);
    end
    if (env.dumps.exists(idle_channel) || env.swaps.exists(idle_channel))
      $error("channel %0d: %0d dumps and %0d swaps after TRKs that were not found", idle_channel,
             env.dumps.exists(idle_channel) ? env.dumps[idle_channel].size() : 0,
             env.swaps.exists(idle_channel) ? env.swaps[idle_channel].size() : 0);
    args = '{default: 0};
    args[0] = 32'(idle_channel);
    env.command(OP_STOP, args, ACK_BAD_STATE, ack, "STOP of the channel that the TRKs named");
  endtask

  task automatic search_code(int tag, int bin_count, bit window, bit reuse, string what, output int id);
    bit [31:0] args[6];
    acq_args(args, tag, 0, Slot, 1, 0, code_length, 1, 1, FirstDoppler, DopplerStep, bin_count, 0,
             reuse, window, 5, 1);
    acq(args, ACK_OK, what, id);
    if (id >= 0) wait_acq_record(id, what);
  endtask

  // The case needs these valid peaks in the model's result
  function void expect_peaks(int id, bit [3:0] valid, string what);
    bit [3:0] seen;
    if (id < 0 || launches[id].result == null) return;
    foreach (seen[i]) seen[i] = launches[id].result.peaks[i].valid;
    if (seen != valid) $error("%s: the model has valid peaks %b, the test needs %b", what, seen, valid);
  endfunction

  task automatic not_found(int channel, int descriptor, int tag, int peak, string what);
    bit [31:0] args[6];
    bit [511:0] ack;
    int status;
    trk_from_acq_args(args, channel, descriptor, tag, peak, 1, 2, 1, 120, 0, 40);
    status = handoff_status(args);
    if (status != ACK_TAG_NOT_FOUND)
      $error("%s: the model gives %s, the newest entry of tag %0d has no peak %0d", what,
             status_name(status), tag, peak);
    env.command(OP_TRK, args, status, ack, what);
  endtask
endclass

// TRK from a result whose code rate sits on the len x 2^22 limit. With a ratio of 2^20 and one
// bin at 43,008 with a step of 8, every refined Doppler word lies in 43,005 to 43,011, so the
// result adds exactly 10 to the chip rate word. Descriptor 2 then gives 256 x 2^22 on a
// 256-chip code and descriptor 3 one more.
class ppy_tb_test_acq_handoff_rate extends ppy_tb_search_test;
  localparam int SamplesPerChip = 4;
  localparam int Slot = 23;
  localparam int CodeLength = 256;
  localparam bit [31:0] Ratio = 32'h0010_0000;
  localparam bit [31:0] Doppler = 32'd43008;
  localparam bit [31:0] DopplerStep = 32'd8;

  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 1_500_000;
  endfunction

  task automatic body();
    bit code[];
    bit [31:0] args[6];
    bit [511:0] ack;
    int exact_id, above_id;
    int status;
    int channel = rng.below(env.num_channels);
    int other = (channel + 1 + rng.below(env.num_channels - 1)) % env.num_channels;
    start_search_reader();
    env.set_ctrl(0, 1);

    for (int d = 2; d < 4; d++) begin
      env.write_reg(16'(desc_addr(d, 0)), {22'd0, 2'(MOD_BPSK), 2'd0, 6'(SamplesPerChip)});
      env.write_reg(16'(desc_addr(d, 1)), 32'h4000_0000 - 32'd12 + 32'(d));
      env.write_reg(16'(desc_addr(d, 2)), 32'd0);
      env.write_reg(16'(desc_addr(d, 3)), Ratio);
      env.write_reg(16'(desc_addr(d, 4)), 32'd0);
    end
    random_code(code, CodeLength);
    env.load_code(Slot, code);
    set_snapshot_threshold(SamplesPerChip / 2);

    search(30, 2, "ACQ on descriptor 2", exact_id);
    search(31, 3, "ACQ on descriptor 3", above_id);

    // One above the limit, then exactly on it
    trk_from_acq_args(args, other, 3, 31, 0, 1, 2, 1, 120, 0, 40);
    status = handoff_status(args);
    if (status != ACK_BAD_RATE)
      $error("TRK from tag 31: the model gives %s, the rate is len x 2^22 + 1",
             status_name(status));
    env.command(OP_TRK, args, status, ack, "TRK from tag 31, rate len x 2^22 + 1");
    trk_from_acq_args(args, channel, 2, 30, 0, 1, 2, 1, 120, 0, 40);
    status = handoff_status(args);
    if (status != ACK_OK)
      $error("TRK from tag 30: the model gives %s, the rate is exactly len x 2^22",
             status_name(status));
    env.command(OP_TRK, args, status, ack, "TRK from tag 30, rate exactly len x 2^22");

    // The accepted channel runs, the rejected one stays idle
    if (status == ACK_OK) begin
      wait_dumps(channel, 3, 400_000);
      if (!env.dumps.exists(channel) || env.dumps[channel].size() < 3)
        $error("channel %0d: fewer than 3 dumps after the TRK from tag 30", channel);
    end
    args = '{default: 0};
    args[0] = 32'(other);
    env.command(OP_STOP, args, ACK_BAD_STATE, ack, "STOP of the channel whose TRK was rejected");
  endtask

  task automatic search(int tag, int descriptor, string what, output int id);
    bit [31:0] args[6];
    acq_args(args, tag, descriptor, Slot, 0, 0, CodeLength, 1, 3, Doppler, DopplerStep, 1);
    acq(args, ACK_OK, what, id);
    if (id >= 0) wait_acq_record(id, what);
  endtask
endclass

// Searches of receiver noise on a 10.23 Mcps descriptor with the L1 chip-to-carrier ratio
// (2^32 / 1,540), one fresh random code a length, each REC_ACQ checked against the model
virtual class ppy_tb_acq_noise_search extends ppy_tb_search_test;
  localparam int DescAided = 7;
  localparam int FirstCodeSlot = 20;
  localparam int TrackSlot = 3;
  localparam bit [31:0] FirstDoppler = 32'd835_591;
  localparam bit [31:0] DopplerStep = 32'd142_826;

  int next_tag;
  int next_slot;

  function new(ppy_tb_env test_env);
    super.new(test_env);
    next_tag  = 300;
    next_slot = FirstCodeSlot;
  endfunction

  task automatic setup_noise_search();
    start_search_reader();
    setup_search_bands();
    env.set_descriptor(DescAided, 4, MOD_BPSK, 0, L5ChipRate, 0.7e6, 1540.0 * L5ChipRate);
    env.set_ctrl(0, 1);
    set_snapshot_threshold(4);
  endtask

  task automatic load_random_code(int len, output int slot);
    bit code[];
    random_code(code, len);
    slot = next_slot++;
    env.load_code(slot, code);
  endtask

  // One ACQ of a loaded code, waited on to its REC_ACQ
  task automatic search_once(int slot, int len, int spc_code, int fold_code, int tcoh,
                             int bin_count, bit reuse = 0, bit window = 0, int window_start = 0,
                             int window_len = 0);
    bit [31:0] args[6];
    int id;
    string what = $sformatf(
        "ACQ len %0d spc %0d fold %0d T %0d", len, 1 << spc_code, 1 << fold_code,
        tcoh * len * (1 << spc_code)
    );
    if (window) what = {what, $sformatf(" window %0d+%0d", window_start, window_len)};
    acq_args(args, next_tag++, DescAided, slot, spc_code, fold_code, len, 1, tcoh, FirstDoppler,
             DopplerStep, bin_count, 0, reuse, window, window_start, window_len);
    acq(args, ACK_OK, what, id);
    if (id < 0 || !launches[id].acked || env.ack_status(launches[id].ack) != ACK_OK) return;
    wait_acq_record(id, what);
    if (launches[id].have_record && launches[id].result == null)
      $error("%s: REC_ACQ with flags %h was not checked against the model", what,
             record_flags(launches[id].record));
  endtask

  task automatic search_fresh_code(int len, int spc_code, int fold_code, int tcoh, int bin_count,
                                   bit window = 0, int window_start = 0, int window_len = 0);
    int slot;
    load_random_code(len, slot);
    search_once(slot, len, spc_code, fold_code, tcoh, bin_count, 0, window, window_start,
                window_len);
  endtask

  // Up to eight channels on a 1,023-chip code, so the correlator reads the code memory while
  // the search does
  task automatic start_tracking();
    bit code[];
    longint unsigned start;
    int channels = env.num_channels < 8 ? env.num_channels : 8;
    random_code(code, 1023);
    env.load_code(TrackSlot, code);
    for (int c = 0; c < channels; c++) begin
      ppy_tb_signal signal = short_signal(
          code, env.fe.core_time + 64'(rng.below(4092)), real'(rng.range(-900, 900))
      );
      env.fe.signals.push_back(signal);
      env.track(c, DescFixed, signal, TrackSlot, 2, 4, 1, 120, 0, 8, start);
    end
  endtask
endclass

// Folded searches whose coherent interval is the shortest the search admits (T = NL + 64) or
// a few samples longer, four bins each so that several main passes follow one another
class ppy_tb_test_acq_fold_min_interval extends ppy_tb_acq_noise_search;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 2_000_000;
  endfunction

  task automatic body();
    int shortest = env.num_lanes + 64;
    int slot;
    setup_noise_search();

    // Fold 2 and fold 4 on one snapshot at spc 1
    load_random_code(shortest, slot);
    search_once(slot, shortest, 0, 1, 1, 4);
    search_once(slot, shortest, 0, 2, 1, 4, 1);

    // Fold 4 at spc 2 on a code of half the length
    search_fresh_code(shortest / 2, 1, 2, 1, 4);

    // T = NL + 68 and NL + 80
    search_fresh_code(shortest + 4, 0, 2, 1, 4);
    search_fresh_code(shortest + 16, 0, 2, 1, 4);
  endtask
endclass

// Searches of codes whose last 64-chip word holds one to three chips: len NL + 1 at tcoh 2,
// spc 1 and 2, fold 1 and 2, and a one-chip window. The ACQs after the first run while
// channels track. Folded ACQs keep T at least NL + 128, away from the shortest intervals that
// acq_fold_min_interval runs.
class ppy_tb_test_acq_partial_word extends ppy_tb_acq_noise_search;
  localparam int BlockClocks = 10_240;

  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 3_000_000;
  endfunction

  // Shortest length of at least minimum chips whose last word holds tail chips
  static function int tail_length(int tail, int minimum);
    return 64 * ((minimum - tail + 63) / 64) + tail;
  endfunction

  task automatic body();
    int shortest = env.num_lanes + 64;
    int len, bin_clocks;
    setup_noise_search();
    search_fresh_code(env.num_lanes + 1, 0, 0, 2, 1);

    start_tracking();
    search_fresh_code(tail_length(1, shortest / 2), 1, 0, 1, 1);
    search_fresh_code(tail_length(2, shortest + 64), 0, 1, 1, 1);
    search_fresh_code(tail_length(2, shortest / 2 + 32), 1, 1, 1, 1);

    // Enough bins that the passes outlast a block, so they meet every tracking slot
    len = tail_length(3, shortest);
    bin_clocks = 2 * len * ((len + env.num_lanes - 1) / env.num_lanes);
    search_fresh_code(len, 0, 0, 2, (BlockClocks + bin_clocks - 1) / bin_clocks);

    search_fresh_code(tail_length(1, shortest), 0, 0, 1, 1, 1, 10, 1);
  endtask
endclass

// Folded searches whose code-phase window starts at or above len / fold, beside one that starts
// below it. One snapshot at spc 1 and one at spc 2 on a 1,024-chip code, coherent over ten
// periods (1 ms) so that the bins tell the Doppler apart, and a signal per search at a known
// phase inside its window. Each REC_ACQ is checked against the model, its resolved phase and
// handoff against the signal, and the handoff once more through TRK and LATCH. The first search
// at spc 1 is fold 4 from chip 300 over 10 chips with the signal at chip 305.
//
// With crossing every window runs on past a multiple of len / fold, with the signal 2 chips beyond
// it, so the signal's lane index is its folded phase plus the folded phase count.
class ppy_tb_test_acq_fold_window extends ppy_tb_acq_noise_search;
  localparam int Length = 1024;
  localparam int Periods = 10;
  localparam real CodeCn0 = 58.0;

  bit crossing;
  int next_channel;

  function new(ppy_tb_env test_env, bit cross_folded = 0);
    super.new(test_env);
    crossing = cross_folded;
    next_channel = 0;
  endfunction

  virtual function longint unsigned cycle_budget();
    return 4_000_000;
  endfunction

  task automatic body();
    setup_noise_search();
    if (crossing) snapshot(0, '{2, 1, 2}, '{0, 0, 0}, '{16, 16, 16});
    else snapshot(0, '{2, 1, 2}, '{300, 700, 100}, '{10, 16, 16});
    snapshot(1, '{2, 1, 1}, '{0, 0, 0}, '{16, 16, 16});
  endtask

  // A window start of 0 is drawn: fold 4 at or above len / 4, fold 2 at or above len / 2, and
  // the last search of a snapshot below len / fold as the control
  task automatic snapshot(int spc_code, int fold_codes[3], int starts[3], int lengths[3]);
    bit codes[3][];
    int slots[3];
    int chips[3];
    ppy_tb_signal signals[3];
    bit [511:0] acks[3];
    int channels[3];
    int spc = 1 << spc_code;
    real step_hz = real'(DopplerStep) / TwoTo32 * SampleRateHz;
    real first_hz = real'(FirstDoppler) / TwoTo32 * SampleRateHz;
    longint unsigned start;
    set_snapshot_threshold(4 / spc);
    for (int q = 0; q < 3; q++) begin
      int folded_chips = Length >> fold_codes[q];
      random_code(codes[q], Length);
      slots[q] = next_slot++;
      env.load_code(slots[q], codes[q]);
      if (crossing)
        starts[q] = folded_chips * (q == 2 ? 1 : 2 + rng.below((1 << fold_codes[q]) - 1)) -
            lengths[q] / 2 + 2;
      else if (starts[q] == 0)
        starts[q] = q == 2 ? 8 + rng.below(folded_chips - 8 - lengths[q]) :
            folded_chips + rng.below(Length - folded_chips - lengths[q]);
      chips[q] = (starts[q] + lengths[q] / 2) % Length;
    end

    // Every code sits a random fraction of a chip past chip c at S0
    align_to_block(start);
    for (int q = 0; q < 3; q++) begin
      signals[q] = make_signal(codes[q], MOD_BPSK, L5ChipRate, 1540.0 * L5ChipRate, 0.7e6,
                               first_hz + step_hz * (0.5 * rng.uniform() - 0.25), CodeCn0, start);
      signals[q].chips_at_zero += real'(chips[q]) + rng.uniform();
      env.fe.signals.push_back(signals[q]);
    end

    for (int q = 0; q < 3; q++) begin
      ppy_tb_acq_launch launch;
      bit [31:0] args[6];
      int tag = next_tag;
      string what = $sformatf("spc %0d fold %0d window %0d+%0d, signal at chip %0d", spc,
                              1 << fold_codes[q], starts[q], lengths[q], chips[q]);
      search_once(slots[q], Length, spc_code, fold_codes[q], Periods, 2, q != 0, 1, starts[q],
                  lengths[q]);
      if (!by_tag.exists(tag) || !by_tag[tag].have_record) continue;
      launch = by_tag[tag];
      if (q == 0 && record_time(launch.record) != start)
        $error("%s: capture started at %0d, the codes were placed for %0d", what,
               record_time(launch.record), start);
      check_acq_truth(launch, signals[q], what, 1);
      channels[q] = next_channel++ % env.num_channels;
      trk_from_acq_args(args, channels[q], DescAided, tag, 0, 2, 4, 1, 120, 0, 8);
      env.command(OP_TRK, args, ACK_OK, acks[q], {"TRK from ", what});
    end
    for (int q = 0; q < 3; q++)
    if (acks[q] != '0)
      check_latched_phase(channels[q], signals[q], acks[q], $sformatf(
                          "spc %0d fold %0d window from %0d", spc, 1 << fold_codes[q], starts[q]));
  endtask
endclass

// Searches on both sides of the replica rate limits (0 to 2^33 - 1) and of the signed Doppler
// range, on a code of NL + 64 chips in receiver noise. Accepted ACQs are checked against the
// model, and a refused one must leave the snapshot, the result table and the queue as they were.
//
// The steep descriptors have the largest carrier ratio, 0xFFFF_FFFF, so (dop x ratio) >>> 32 is
// dop - 1 for a positive dop and dop itself for a negative one. At s = 1 and 4 samples a chip
// (D = 4) that gives R = 2^32 + 4 (dop - 1) above 0 and 2^32 + 4 dop below it:
//   0x4000_0000 gives 2^33 - 4 and 0x4000_0001 gives 2^33,
//   0xC000_0000 gives 0 and 0xBFFF_FFFF gives -4.
// At s = 1, R = 2^33 - 1 needs D x ((dop x ratio) >>> 32) = 2^32 - 1, so D must be odd. With 3
// samples a chip (D = 3) 0x5555_5556 gives 2^32 + 3 x 0x5555_5555. With 6 samples a chip at s = 2 (D = 3),
// R = 2^31 + 3 dop below 0, so 0xD555_5555 (-715,827,883) gives -1 and 0xD555_5556 gives 2.
class ppy_tb_test_acq_rate_limit extends ppy_tb_acq_noise_search;
  localparam int DescSteep = 0;
  localparam int DescThree = 1;
  localparam int DescSix = 2;
  localparam bit [31:0] SteepRatio = 32'hFFFF_FFFF;
  localparam int BlockClocks = 10_240;

  int code_slot;
  int code_length;

  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 2_000_000;
  endfunction

  task automatic body();
    int first_id, reuse_id, id;
    int refused_tag;
    int status;
    bit [31:0] args[6];
    bit [511:0] ack;
    code_length = env.num_lanes + 64;
    setup_noise_search();
    set_steep_descriptor(DescSteep, 4);
    set_steep_descriptor(DescThree, 3);
    set_steep_descriptor(DescSix, 6);
    load_random_code(code_length, code_slot);

    // The case as found, about 2.12 chips a sample
    rate_case(DescSteep, 0, 0, 32'h4800_0000, 0, 1, 0, ACK_BAD_RATE, "2.12 chips a sample", id);

    // About 1.94 chips a sample at fold 1, then a refused fresh ACQ ahead of a reuse
    rate_case(DescSteep, 0, 0, 32'h3C00_0000, 0, 1, 0, ACK_OK, "1.94 chips a sample, fold 1",
              first_id);
    refused_tag = next_tag;
    rate_case(DescSteep, 0, 0, 32'h7C00_0000, 0, 1, 0, ACK_BAD_RATE,
              "2.94 chips a sample, fold 1", id);
    rate_case(DescSteep, 0, 2, 32'h7C00_0000, 0, 1, 1, ACK_BAD_RATE,
              "2.94 chips a sample, fold 4, reuse", id);
    rate_case(DescSteep, 0, 1, 32'h3C00_0000, 0, 1, 1, ACK_OK,
              "1.94 chips a sample, fold 2, reuse", reuse_id);
    same_snapshot(first_id, reuse_id, "reuse after the refused 2.94 chips a sample");
    trk_from_acq_args(args, 0, DescSteep, refused_tag, 0, 1, 2, 1, 120, 0, 40);
    status = handoff_status(args);
    if (status != ACK_TAG_NOT_FOUND)
      $error("TRK from the refused tag %0d: the model gives %s, TAG_NOT_FOUND expected",
             refused_tag, status_name(status));
    env.command(OP_TRK, args, ACK_TAG_NOT_FOUND, ack, "TRK from the tag of a refused ACQ");

    // Lower limit
    rate_case(DescSteep, 0, 0, 32'hC400_0000, 0, 1, 1, ACK_OK, "0.06 chips a sample", id);
    rate_case(DescSteep, 0, 0, 32'hC000_0000, 0, 1, 1, ACK_OK, "R exactly 0", id);
    rate_case(DescSteep, 0, 0, 32'hBFFF_FFFF, 0, 1, 1, ACK_BAD_RATE, "R = -4", id);
    rate_case(DescSteep, 0, 0, 32'h8000_0000, 0, 1, 0, ACK_BAD_RATE, "R = -2^32", id);

    // Upper limit at D = 4, exact 2^33 refused
    rate_case(DescSteep, 0, 0, 32'h4000_0001, 0, 1, 1, ACK_BAD_RATE, "R exactly 2^33", id);

    // Negative steps, where the first bin has the highest rate
    rate_case(DescSteep, 0, 0, 32'h4000_0000, 32'hFF00_0000, 3, 1, ACK_OK,
              "3 bins down from 2^33 - 4", id);
    rate_case(DescSteep, 0, 0, 32'h4000_0001, 32'hFF00_0000, 3, 1, ACK_BAD_RATE,
              "3 bins down from 2^33", id);
    rate_case(DescSteep, 0, 0, 32'hC200_0000, 32'hFF00_0000, 3, 1, ACK_OK,
              "3 bins down to R = 0", id);
    rate_case(DescSteep, 0, 0, 32'hC200_0000, 32'hFF00_0000, 4, 1, ACK_BAD_RATE,
              "4 bins down to R < 0", id);

    // Only the last bin out of range: 0x3C00_0000 + 4 x 0x0100_0001 = 0x4000_0004 gives
    // 2^33 + 12, bin 3 at 0x3F00_0003 is inside
    rate_case(DescSteep, 0, 0, 32'h3C00_0000, 32'h0100_0001, 5, 1, ACK_BAD_RATE,
              "5 bins, the last at 2^33 + 12", id);
    rate_case(DescSteep, 0, 0, 32'h3C00_0000, 32'h0100_0001, 4, 1, ACK_OK,
              "4 bins below the limit", id);

    // The aided descriptor's ratio of 1 / 1,540 keeps R near 2^32 at any Doppler word, so
    // only the signed range of dop decides here
    rate_case(DescAided, 0, 0, 32'h7FFF_FFFE, 32'd1, 3, 1, ACK_BAD_RATE,
              "Doppler 2^31 - 2 up to 2^31", id);
    rate_case(DescAided, 0, 0, 32'h7FFF_FFFE, 32'd1, 2, 1, ACK_OK,
              "Doppler 2^31 - 2 up to 2^31 - 1", id);
    rate_case(DescAided, 0, 0, 32'h8000_0001, 32'hFFFF_FFFF, 3, 1, ACK_BAD_RATE,
              "Doppler -2^31 + 1 down to -2^31 - 1", id);
    rate_case(DescAided, 0, 0, 32'h8000_0001, 32'hFFFF_FFFF, 2, 1, ACK_OK,
              "Doppler -2^31 + 1 down to -2^31", id);

    queue_after_refusals();

    // 2^33 - 1 exactly at D = 3
    set_snapshot_threshold(3);
    rate_case(DescThree, 0, 0, 32'h5555_5556, 0, 1, 0, ACK_OK, "R exactly 2^33 - 1", id);
    rate_case(DescThree, 0, 2, 32'h5555_5556, 0, 1, 1, ACK_OK, "R exactly 2^33 - 1, fold 4",
              id);
    rate_case(DescThree, 0, 0, 32'h5555_5557, 0, 1, 1, ACK_BAD_RATE, "R = 2^33 + 2", id);

    // s = 2 at D = 3 around R = 0
    rate_case(DescSix, 1, 0, 32'hD555_5555, 0, 1, 0, ACK_BAD_RATE, "spc 2, R exactly -1", id);
    rate_case(DescSix, 1, 0, 32'hD555_5556, 0, 1, 0, ACK_OK, "spc 2, R = 2", id);

    // Fold 4 at 1.94 chips a sample with every channel tracking, over enough bins that the
    // passes outlast a block. At fold 4 a bin is one pass of len samples, and the last bin
    // stays below 0x3F00_0000.
    set_snapshot_threshold(4);
    track_every_channel();
    rate_case(DescSteep, 0, 2, 32'h3C00_0000, 32'h0008_0000,
              (BlockClocks + code_length - 1) / code_length, 0, ACK_OK,
              "1.94 chips a sample, fold 4, every channel tracking", id);
  endtask

  task automatic set_steep_descriptor(int index, int samples_per_chip);
    env.write_reg(16'(desc_addr(index, 0)), {22'd0, 2'(MOD_BPSK), 2'd0, 6'(samples_per_chip)});
    env.write_reg(16'(desc_addr(index, 1)), 32'((64'd1 << 32) / samples_per_chip));
    env.write_reg(16'(desc_addr(index, 2)), hz_to_word(0.7e6));
    env.write_reg(16'(desc_addr(index, 3)), SteepRatio);
    env.write_reg(16'(desc_addr(index, 4)), 32'd0);
  endtask

  // ACQ of the test code over tcoh 1 and nnc 1, whose status the model must agree with
  function void rate_args(output bit [31:0] args[6], input int descriptor, int spc_code,
                          int fold_code, bit [31:0] first, bit [31:0] step, int bin_count,
                          bit reuse, int expected, string what);
    ppy_tb_acq_config cfg = new();
    int status;
    acq_args(args, next_tag++, descriptor, code_slot, spc_code, fold_code, code_length, 1, 1,
             first, step, bin_count, 0, reuse);
    cfg.decode(args);
    cfg.take_descriptor(env.model);
    status = cfg.check_status(env.num_lanes);
    if (status != expected)
      $error("%s: the model gives %s, %s expected", what, status_name(status),
             status_name(expected));
  endfunction

  task automatic rate_case(int descriptor, int spc_code, int fold_code, bit [31:0] first,
                           bit [31:0] step, int bin_count, bit reuse, int expected, string what,
                           output int id);
    bit [31:0] args[6];
    rate_args(args, descriptor, spc_code, fold_code, first, step, bin_count, reuse, expected,
              what);
    acq(args, expected, what, id);
    if (id < 0 || expected != ACK_OK || !launches[id].acked ||
        env.ack_status(launches[id].ack) != ACK_OK)
      return;
    wait_acq_record(id, what);
    if (launches[id].have_record && launches[id].result == null)
      $error("%s: REC_ACQ with flags %h was not checked against the model", what,
             record_flags(launches[id].record));
  endtask

  // A reuse must search the snapshot of the capture named, not one that a refused ACQ took
  function void same_snapshot(int capture_id, int reuse_id, string what);
    if (capture_id < 0 || reuse_id < 0 || !launches[capture_id].have_record ||
        !launches[reuse_id].have_record)
      return;
    if (record_time(launches[reuse_id].record) != record_time(launches[capture_id].record))
      $error("%s: S0 %0d, the last accepted capture started at %0d", what,
             record_time(launches[reuse_id].record), record_time(launches[capture_id].record));
  endfunction

  // Refused ACQs take no queue entry. Behind a search of about 16,000 clocks of passes come
  // four refused ACQs and then four reuses, which fill the queue of four exactly.
  task automatic queue_after_refusals();
    bit [31:0] args[6];
    int running_id;
    int refused_ids[4];
    int queued_ids[4];
    bit [31:0] queued_dopplers[4] = '{
        32'h3C00_0000, 32'h3C00_0000, 32'h3C00_0000, 32'hC400_0000
    };
    int queued_folds[4] = '{0, 1, 2, 0};
    int long_bins = (16384 + 2 * code_length - 1) / (2 * code_length);
    longint unsigned push_start = env.cycle;
    acq_args(args, next_tag++, DescAided, code_slot, 0, 0, code_length, 1, 1, FirstDoppler,
             DopplerStep, long_bins);
    push_acq(args, running_id);
    rate_args(args, DescSteep, 0, 0, 32'h4800_0000, 0, 1, 0, ACK_BAD_RATE, "queue: 2.12");
    push_acq(args, refused_ids[0]);
    rate_args(args, DescSteep, 0, 2, 32'h7C00_0000, 0, 1, 1, ACK_BAD_RATE,
              "queue: 2.94 fold 4");
    push_acq(args, refused_ids[1]);
    rate_args(args, DescAided, 0, 0, 32'h7FFF_FFFE, 32'd1, 3, 1, ACK_BAD_RATE,
              "queue: Doppler to 2^31");
    push_acq(args, refused_ids[2]);
    rate_args(args, DescSteep, 0, 0, 32'h3C00_0000, 32'h0100_0001, 5, 0, ACK_BAD_RATE,
              "queue: last bin out");
    push_acq(args, refused_ids[3]);
    foreach (queued_ids[q]) begin
      rate_args(args, DescSteep, 0, queued_folds[q], queued_dopplers[q], 0, 1, 1, ACK_OK,
                $sformatf("queue: reuse %0d", q));
      push_acq(args, queued_ids[q]);
    end
    $display("search: nine ACQs pushed in %0d core clocks", env.cycle - push_start);
    if (running_id >= 0 && launches[running_id].have_record)
      $error("queue: the running search ended before the last push, so the queue was not full");

    wait_acq_ack(running_id, ACK_OK, "queue: running search");
    foreach (refused_ids[q])
    wait_acq_ack(refused_ids[q], ACK_BAD_RATE, $sformatf("queue: refused %0d", q));
    foreach (queued_ids[q]) wait_acq_ack(queued_ids[q], ACK_OK, $sformatf("queue: reuse %0d", q));
    foreach (queued_ids[q])
    if (queued_ids[q] >= 0 && launches[queued_ids[q]].acked &&
        env.ack_status(launches[queued_ids[q]].ack) == ACK_OK) begin
      wait_acq_record(queued_ids[q], $sformatf("queue: reuse %0d", q));
      same_snapshot(running_id, queued_ids[q], $sformatf("queue: reuse %0d", q));
    end
  endtask

  // One signal on a 1,023-chip code, tracked by every channel
  task automatic track_every_channel();
    bit code[];
    ppy_tb_signal signal;
    longint unsigned start;
    random_code(code, 1023);
    env.load_code(TrackSlot, code);
    signal = short_signal(code, env.fe.core_time + 64'(rng.below(4092)),
                          real'(rng.range(-900, 900)));
    env.fe.signals.push_back(signal);
    for (int c = 0; c < env.num_channels; c++)
      env.track(c, DescFixed, signal, TrackSlot, 2, 4, 1, 120, 0, 8, start);
    for (int c = 0; c < env.num_channels; c++) begin
      wait_dumps(c, 1, 200_000);
      if (!env.dumps.exists(c)) $error("channel %0d: no dump before the search", c);
    end
  endtask
endclass

// Returns the search test of that name, or null when there is none
function automatic ppy_tb_test make_search_test(string name, ppy_tb_env env);
  ppy_tb_test_acq_bpsk acq_bpsk;
  ppy_tb_test_acq_fold acq_fold;
  ppy_tb_test_acq_bin_edge acq_bin_edge;
  ppy_tb_test_acq_tag acq_tag;
  ppy_tb_test_acq_burst acq_burst;
  ppy_tb_test_acq_fe_reset acq_fe_reset;
  ppy_tb_test_acq_abort_capture acq_abort_capture;
  ppy_tb_test_acq_fields acq_fields;
  ppy_tb_test_acq_spc_code3 acq_spc_code3;
  ppy_tb_test_acq_handoff_spc1 acq_handoff_spc1;
  ppy_tb_test_acq_handoff_sweep acq_handoff_sweep;
  ppy_tb_test_acq_duplicate_tag acq_duplicate_tag;
  ppy_tb_test_acq_handoff_rate acq_handoff_rate;
  ppy_tb_test_acq_fold_min_interval acq_fold_min_interval;
  ppy_tb_test_acq_partial_word acq_partial_word;
  ppy_tb_test_acq_fold_window acq_fold_window;
  ppy_tb_test_acq_rate_limit acq_rate_limit;
  ppy_tb_test sync_test;
  case (name)
    "acq_bpsk": begin
      acq_bpsk = new(env);
      return acq_bpsk;
    end
    "acq_fold2": begin
      acq_fold = new(env, 1, 1024);
      return acq_fold;
    end
    "acq_fold4": begin
      acq_fold = new(env, 2, 4092);
      return acq_fold;
    end
    "acq_bin_edge": begin
      acq_bin_edge = new(env);
      return acq_bin_edge;
    end
    "acq_tag": begin
      acq_tag = new(env);
      return acq_tag;
    end
    "acq_burst": begin
      acq_burst = new(env);
      return acq_burst;
    end
    "acq_fe_reset": begin
      acq_fe_reset = new(env);
      return acq_fe_reset;
    end
    "acq_abort_capture": begin
      acq_abort_capture = new(env);
      return acq_abort_capture;
    end
    "acq_fields": begin
      acq_fields = new(env);
      return acq_fields;
    end
    "acq_spc_code3": begin
      acq_spc_code3 = new(env);
      return acq_spc_code3;
    end
    "acq_handoff_spc1": begin
      acq_handoff_spc1 = new(env);
      return acq_handoff_spc1;
    end
    "acq_handoff_sweep1": begin
      acq_handoff_sweep = new(env, 0);
      return acq_handoff_sweep;
    end
    "acq_handoff_sweep2": begin
      acq_handoff_sweep = new(env, 1);
      return acq_handoff_sweep;
    end
    "acq_handoff_wrap": begin
      acq_handoff_sweep = new(env, 0, 1);
      return acq_handoff_sweep;
    end
    "acq_duplicate_tag": begin
      acq_duplicate_tag = new(env);
      return acq_duplicate_tag;
    end
    "acq_handoff_rate": begin
      acq_handoff_rate = new(env);
      return acq_handoff_rate;
    end
    "acq_fold_min_interval": begin
      acq_fold_min_interval = new(env);
      return acq_fold_min_interval;
    end
    "acq_partial_word": begin
      acq_partial_word = new(env);
      return acq_partial_word;
    end
    "acq_fold_window": begin
      acq_fold_window = new(env);
      return acq_fold_window;
    end
    "acq_fold_window_cross": begin
      acq_fold_window = new(env, 1);
      return acq_fold_window;
    end
    "acq_rate_limit": begin
      acq_rate_limit = new(env);
      return acq_rate_limit;
    end
    default: begin
      sync_test = make_sync_test(name, env);
      return sync_test != null ? sync_test : make_host_test(name, env);
    end
  endcase
endfunction
