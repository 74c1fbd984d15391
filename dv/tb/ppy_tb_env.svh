// Environment: drivers, DRAM model, ring reader, model hookup and checks
class ppy_tb_env;
  virtual ppy_tb_core_if         core_vif;
  virtual ppy_tb_fe_if           fe_vif;
  virtual ppy_tb_axil_if         axil_vif;
  virtual ppy_tb_axi_if          axi_vif;

  int                            num_channels;
  int                            num_lanes;
  longint unsigned               seed;
  ppy_tb_rng                     rng;
  ppy_tb_rng                     axil_rng;
  ppy_tb_rng                     memory_rng;
  ppy_model                      model;
  ppy_tb_axil_driver             axil;
  ppy_tb_axi_memory              memory;
  ppy_tb_fe_driver               fe;

  // Commands and their acknowledgments
  int                            next_cmd_id;
  int                            pushed_opcode[int];
  bit                    [511:0] acks[int];
  event                          record_seen;
  bit                    [ 31:0] arg_cache            [6];
  bit                            arg_cache_valid;
  bit                            running[int];
  semaphore                      push_lock;

  // Ring as firmware sees it
  bit                    [ 39:0] ring_base;
  int unsigned                   ring_size_log2;
  int unsigned                   consumed;
  int unsigned                   last_done;
  bit                            reader_paused;
  bit                            reader_active;
  int unsigned                   poll_min;
  int unsigned                   poll_span;
  int unsigned                   done_reads;
  int unsigned                   done_reads_in_flight;
  bit                            seq_known;
  int unsigned                   next_seq;
  longint unsigned               sequence_hole;
  longint unsigned               overflow_total;
  bit                            write_error_expected;

  // Everything read from the ring since the last core reset
  bit                    [511:0] records              [$];
  bit                    [511:0] dumps[int]               [$];
  bit                    [511:0] swaps[int]               [$];
  bit                    [511:0] latches              [$];
  bit                    [511:0] syncs[int]               [$];
  int unsigned                   type_count[int];

  bit                            show_records;

  // Task settings of each channel for the lock check
  ppy_tb_signal                  lock_signal[int];
  int                            lock_spc[int];
  int                            lock_early[int];
  int                            lock_very_early[int];
  int                            lock_tcoh[int];
  int                            descriptor_spc[int];

  // Core clock count and watchdog
  bit                            clocked;
  longint unsigned               cycle;
  longint unsigned               cycle_limit;
  string                         test_name;

  function new(virtual ppy_tb_core_if core_port, virtual ppy_tb_fe_if fe_port,
               virtual ppy_tb_axil_if axil_port, virtual ppy_tb_axi_if axi_port, int channels,
               int lanes, longint unsigned test_seed);
    core_vif = core_port;
    fe_vif = fe_port;
    axil_vif = axil_port;
    axi_vif = axi_port;
    num_channels = channels;
    num_lanes = lanes;
    seed = test_seed;
    rng = new(seed);
    push_lock = new(1);
    model = new(num_channels, num_lanes);
    axil_rng = new(seed ^ 64'h1111);
    memory_rng = new(seed ^ 64'h2222);
    axil = new(axil_vif, axil_rng);
    memory = new(axi_vif, memory_rng);
    fe = new(fe_vif, model, seed);
    cycle_limit = 2_000_000;
    clocked = 0;
    cycle = 0;
    show_records = $test$plusargs("show_records");
    model.set_verbose($test$plusargs("model_notes"));
    reader_paused = 0;
    reader_active = 0;
    poll_min = 20;
    poll_span = 200;
    done_reads = 0;
    done_reads_in_flight = 0;
    test_name = "";
    ring_base = 40'h12_3456_0000;
    ring_size_log2 = 8;
    clear_host_state();
  endfunction

  function void clear_host_state();
    next_cmd_id = 0;
    pushed_opcode.delete();
    acks.delete();
    running.delete();
    arg_cache_valid = 0;
    consumed = 0;
    last_done = 0;
    seq_known = 0;
    next_seq = 0;
    sequence_hole = 0;
    overflow_total = 0;
    write_error_expected = 0;
    records.delete();
    dumps.delete();
    swaps.delete();
    latches.delete();
    syncs.delete();
    type_count.delete();
  endfunction

  // Background processes
  // A falling reset edge before the first clock, so random initial state never reaches a port
  task automatic start();
    if ($realtime == 0) begin
      core_vif.rst_n = 1;
      fe_vif.rst_n   = 1;
      #0.2;
    end
    core_vif.rst_n = 0;
    fe_vif.rst_n   = 0;
    axil.clear();
    cycle = 0;
    clocked = 1;
    fork
      fe.run();
      ring_reader();
    join_none
  endtask

  // Per-clock work, called from the testbench top on every core clock edge once the test has
  // started. The counter, watchdog and ring watch live here rather than in forked tasks, so
  // they cost no process wake-up on every clock.
  function void core_clock(logic rst_n);
    cycle++;
    if (cycle == cycle_limit) begin
      $error("watchdog: %s still running after %0d core clocks", test_name, cycle);
      $display("%s: 0 passed, 1 failed", test_name);
      $fatal(1, "hang");
    end
    if (rst_n) ring_full_watch();
  endfunction

  // Tells the model when the record path may be blocked: the ring full or nearly so, or the
  // writer stopped by an error response. Four slots of margin cover the bursts in flight.
  local function void ring_full_watch();
    if (memory.stopped ||
        longint'(memory.acked_index) + 4 >= longint'(consumed) + (longint'(1) << ring_size_log2))
      model.store.note_ring_full(fe.core_time);
  endfunction

  // Every wait steps through each edge, because a process that slept past them would lose its
  // place among the processes woken by the last one, which decides who takes the register
  // port first and so changes the stimulus.
  task automatic core_cycles(int unsigned n);
    repeat (n) @(posedge core_vif.clk);
  endtask

  task automatic wait_samples(longint unsigned n);
    longint unsigned target = fe.samples_accepted + n;
    while (fe.samples_accepted < target) @(posedge fe_vif.clk);
  endtask

  task automatic wait_block_offset(int lo, int hi);
    do @(posedge fe_vif.clk); while (fe.block_offset() < lo || fe.block_offset() > hi);
  endtask

  // Resets

  task automatic reset_all();
    assert_core_reset();
    fe_vif.rst_n = 0;
    fe.fe_reset();
    model.fe_reset();
    core_cycles(20 + rng.below(20));
    @(negedge fe_vif.clk);
    fe_vif.rst_n = 1;
    release_core_reset();
  endtask

  // The master side of both AXI ports resets with the core
  task automatic assert_core_reset();
    #(real'(1 + rng.below(1000)) * 0.001);
    core_vif.rst_n = 0;
    axil.clear();
    fe.core_reset();
    model.core_reset();
    clear_host_state();
    reader_active = 0;
  endtask

  // Samples stop before release and restart after the core flushed its FIFO
  task automatic release_core_reset(bit first_cycle_access = 0);
    bit [31:0] data;
    fe.enable = 0;
    repeat (3) @(posedge fe_vif.clk);
    @(negedge core_vif.clk);
    core_vif.rst_n = 1;
    @(posedge core_vif.clk);
    if (first_cycle_access) first_cycle_accesses();
    core_cycles(400);
    read_reg(RegSampleTimeLo, data);
    if (data != 0)
      $error("SAMPLE_TIME_LO reads %0d before the first sample after core reset", data);
    read_reg(RegSampleTimeHi, data);
    if (data != 0) $error("SAMPLE_TIME_HI reads %0d after core reset", data);
    fe.core_restart(seed);
    fe.enable = 1;
  endtask

  // A read and a write presented in the first cycle after core_rst_n rises
  task automatic first_cycle_accesses();
    bit [31:0] data;
    bit [1:0] read_resp, write_resp;
    bit read_done, write_done;
    bit [31:0] ctrl_value = 32'h2;
    fork
      axil.read(RegId, data, read_resp, read_done, 1);
      axil.write(RegIrqMask, 32'h7f, write_resp, write_done, 1);
    join
    if (!read_done || read_resp != RespOkay || data != IdValue)
      $error("first read after core reset: done %0b resp %0d data %h", read_done, read_resp, data);
    if (!write_done || write_resp != RespOkay)
      $error("first write after core reset: done %0b resp %0d", write_done, write_resp);
    else model.write_register(RegIrqMask, 32'h7f);
    read_reg(RegIrqMask, data);
    if (data != 32'h7f) $error("IRQ_MASK reads %h after the first-cycle write of 7f", data);
    write_reg(RegCtrl, ctrl_value);
  endtask

  task automatic pulse_fe_reset(int unsigned cycles);
    #(real'(1 + rng.below(1000)) * 0.01);
    fe_vif.rst_n = 0;
    fe.fe_reset();
    model.fe_reset();
    repeat (cycles) @(posedge fe_vif.clk);
    @(negedge fe_vif.clk);
    fe_vif.rst_n = 1;
  endtask

  // Register access

  task automatic write_reg(bit [15:0] addr, bit [31:0] data, bit [1:0] expect_resp = RespOkay);
    bit [1:0] resp;
    bit done;
    axil.write(addr, data, resp, done);
    if (!done) return;
    if (resp != expect_resp)
      $error("write %h to %h: response %0d, expected %0d", data, addr, resp, expect_resp);
    if (resp == RespOkay && addr != RegCmdPush) model.write_register(32'(addr), data);
  endtask

  task automatic read_reg(bit [15:0] addr, output bit [31:0] data,
                          input bit [1:0] expect_resp = RespOkay);
    bit [1:0] resp;
    bit done;
    axil.read(addr, data, resp, done);
    if (done && resp != expect_resp)
      $error("read of %h: response %0d, expected %0d", addr, resp, expect_resp);
  endtask

  task automatic expect_reg(bit [15:0] addr, bit [31:0] expected, bit [31:0] mask = '1);
    bit [31:0] data;
    read_reg(addr, data);
    if ((data & mask) != (expected & mask))
      $error("register %h reads %h, expected %h (mask %h)", addr, data, expected, mask);
  endtask

  task automatic set_ctrl(bit two_bit, bit update_records);
    write_reg(RegCtrl, {30'd0, update_records, two_bit});
    fe.two_bit = two_bit;
    fe.noise_sigma = two_bit ? 2.0 : 3.0;
  endtask

  task automatic setup_ring(bit [39:0] base, int unsigned size_log2);
    ring_base = base;
    ring_size_log2 = size_log2;
    memory.ring_base = base;
    memory.ring_size_log2 = size_log2;
    write_reg(RegRingBaseLo, base[31:0]);
    write_reg(RegRingBaseHi, {24'd0, base[39:32]});
    write_reg(RegRingSizeLog2, size_log2);
    write_reg(RegRingCtrl, 1);
    reader_active = 1;
  endtask

  task automatic set_descriptor(int index, int samples_per_chip, int modulation, bit pilot,
                                real chip_rate_hz, real if_hz, real rf_hz,
                                real subcarrier_hz = 0.0);
    real ratio = rf_hz > 0.0 ? chip_rate_hz / rf_hz * TwoTo32 : 0.0;
    descriptor_spc[index] = samples_per_chip;
    write_reg(16'(desc_addr(index, 0)), {
              19'd0, pilot, 2'd0, 2'(modulation), 2'd0, 6'(samples_per_chip)});
    write_reg(16'(desc_addr(index, 1)), hz_to_word(chip_rate_hz));
    write_reg(16'(desc_addr(index, 2)), hz_to_word(if_hz));
    write_reg(16'(desc_addr(index, 3)), 32'(longint'(ratio)));
    write_reg(16'(desc_addr(index, 4)), hz_to_word(subcarrier_hz));
  endtask

  task automatic set_boc_mask(bit [32:0] mask);
    write_reg(RegBocMaskLo, mask[31:0]);
    write_reg(RegBocMaskHi, {31'd0, mask[32]});
  endtask

  // Primary code bit j of slot s is chip j mod 64 of word 32 s + j / 64
  task automatic load_code(int slot, const ref bit code[]);
    int words = (code.size() + 63) / 64;
    write_reg(RegCodeAddr, 32'(slot * 32));
    for (int w = 0; w < words; w++) begin
      bit [63:0] word = '0;
      for (int b = 0; b < 64; b++) if (64 * w + b < code.size()) word[b] = code[64*w+b];
      write_reg(RegCodeDataLo, word[31:0]);
      write_reg(RegCodeDataHi, word[63:32]);
    end
  endtask

  // Secondary bit j of slot s is bit j mod 64 of secondary word 2 s + j / 64
  task automatic load_secondary(int slot, const ref bit code[]);
    int words = (code.size() + 63) / 64;
    write_reg(RegCodeAddr, 32'(1 << 16) | 32'(2 * slot));
    for (int w = 0; w < words; w++) begin
      bit [63:0] word = '0;
      for (int b = 0; b < 64; b++) if (64 * w + b < code.size()) word[b] = code[64*w+b];
      write_reg(RegCodeDataLo, word[31:0]);
      write_reg(RegCodeDataHi, word[63:32]);
    end
  endtask

  // Commands

  task automatic push(bit [7:0] opcode, bit [31:0] args[6], output int id,
                      input bit allow_full = 0, input bit lock_held = 0);
    bit [1:0] resp;
    bit done;
    int order[$] = {0, 1, 2, 3, 4, 5};
    if (!lock_held) push_lock.get(1);
    order.shuffle();
    foreach (order[k]) begin
      int a = order[k];
      if (!arg_cache_valid || arg_cache[a] != args[a]) write_reg(RegCmdArg0 + 16'(4 * a), args[a]);
      arg_cache[a] = args[a];
    end
    arg_cache_valid = 1;
    id = -1;
    axil.write(RegCmdPush, {24'd0, opcode}, resp, done);
    if (!lock_held) push_lock.put(1);
    if (!done) return;
    if (resp == RespOkay) begin
      int unsigned words[6];
      foreach (words[k]) words[k] = args[k];
      id = next_cmd_id;
      next_cmd_id = (next_cmd_id + 1) % 65536;
      pushed_opcode[id] = opcode;
      model.push_command(id, opcode, words);
    end else if (!(allow_full && resp == RespSlvErr)) begin
      $error("push of opcode %h: response %0d", opcode, resp);
    end
  endtask

  task automatic wait_ack(int id, output bit [511:0] ack, input int unsigned timeout = 200_000);
    longint unsigned limit = cycle + timeout;
    while (!acks.exists(id) && cycle < limit) @(posedge core_vif.clk);
    if (!acks.exists(id)) begin
      $error("no ACK for command %0d within %0d core clocks", id, timeout);
      ack = '0;
    end else begin
      ack = acks[id];
    end
  endtask

  function int ack_status(bit [511:0] ack);
    return int'(ack[2*64+24+:8]);
  endfunction

  function longint unsigned ack_start_block(bit [511:0] ack);
    return 64'(ack[3*64+:38]);
  endfunction

  // Pushes a command and checks the status of its acknowledgment
  task automatic command(bit [7:0] opcode, bit [31:0] args[6], int expect_status,
                         output bit [511:0] ack, input string what = "");
    int id;
    push(opcode, args, id);
    ack = '0;
    if (id < 0) return;
    wait_ack(id, ack);
    if (ack != '0 && ack_status(ack) == ACK_OK && opcode == OP_TRK) running[int'(args[0][5:0])] = 1;
    if (ack != '0 && ack_status(ack) == ACK_OK && opcode == OP_STOP)
      running.delete(int'(args[0][5:0]));
    if (ack != '0 && ack_status(ack) != expect_status)
      $error(
          "%s (cmd %0d, opcode %h): status %s (%h), expected %s (%h)",
          what,
          id,
          opcode,
          status_name(
              ack_status(ack)
          ),
          ack_status(
              ack
          ),
          status_name(
              expect_status
          ),
          expect_status
      );
  endtask

  // TRK with the code phase and Doppler that the signal had at a recent sample
  function void trk_args(output bit [31:0] args[6], input int channel, int descriptor,
                         ppy_tb_signal signal, int slot, int d1, int d2, int tcoh, int pll_bw,
                         int fll_bw, int dll_bw, longint unsigned reference_time);
    real t = fe.time_of(reference_time);
    real phase = signal.code_phase(t);
    longint chip = longint'($floor(phase));
    longint fraction = longint'((phase - real'(chip)) * 262144.0);
    real doppler = signal.doppler_hz + signal.doppler_rate_hz_s * t;
    if (fraction >= 262144) begin
      fraction -= 262144;
      chip++;
    end
    if (chip >= signal.code.size()) chip -= signal.code.size();
    args[0] = {8'd0, 8'(slot), 4'd0, 1'b0, 3'(descriptor), 2'd0, 6'(channel)};
    args[1] = {3'd0, 5'(d2), 3'd0, 5'(d1), 2'd0, 14'(signal.code.size())};
    args[2] = {14'(chip), 18'(fraction)};
    args[3] = hz_to_word(doppler);
    args[4] = reference_time[31:0];
    args[5] = {8'(dll_bw), 8'(fll_bw), 8'(pll_bw), 8'(tcoh)};
    note_task(channel, descriptor, signal, d1, d2, tcoh);
  endfunction

  task automatic track(int channel, int descriptor, ppy_tb_signal signal, int slot, int d1, int d2,
                       int tcoh, int pll_bw, int fll_bw, int dll_bw,
                       output longint unsigned start_block);
    bit [ 31:0] args[6];
    bit [511:0] ack;
    trk_args(args, channel, descriptor, signal, slot, d1, d2, tcoh, pll_bw, fll_bw, dll_bw,
             fe.core_time - 1);
    command(OP_TRK, args, ACK_OK, ack, $sformatf("TRK channel %0d", channel));
    start_block = ack_start_block(ack);
  endtask

  // Ring reader

  local task automatic ring_reader();
    forever begin
      bit [31:0] done_count;
      bit [1:0] resp;
      bit done;
      core_cycles(poll_min + rng.below(poll_span));
      if (!reader_active || reader_paused || !core_vif.rst_n) continue;
      axil.read(RegRingDone, done_count, resp, done);
      if (!done || !reader_active) continue;
      if (resp != RespOkay) $error("RING_DONE read: response %0d", resp);
      done_reads++;
      if (memory.uncommitted_slots() > 0) done_reads_in_flight++;
      if (done_count - last_done > 32'h8000_0000)
        $error("RING_DONE went back from %0d to %0d", last_done, done_count);
      if (longint'(done_count) > longint'(memory.acked_index))
        $error(
            "RING_DONE is %0d but only %0d records have write responses",
            done_count,
            memory.acked_index
        );
      last_done = done_count;
      if (consumed == done_count) continue;
      while (consumed != done_count) begin
        take_record(consumed);
        consumed++;
      end
      write_reg(RegRingRead, consumed);
    end
  endtask

  local function void take_record(int unsigned index);
    bit [39:0] addr = memory.slot_address(index);
    bit [511:0] record;
    int kind;
    if (!memory.line_index.exists(addr)) begin
      $error("ring slot of record %0d (%h) was never written", index, addr);
      return;
    end
    if (memory.line_index[addr] != index) begin
      $error("ring slot of record %0d (%h) still holds record %0d (sequence %0d)", index, addr,
             memory.line_index[addr], record_seq(memory.read_record(addr)));
      return;
    end
    record = memory.read_record(addr);
    kind   = record_type(record);
    if (show_records) $display("record %0d: %s %h", index, record_name(record), record[511:128]);
    check_sequence(record);
    model.check_record(record);
    records.push_back(record);
    type_count[kind] = type_count.exists(kind) ? type_count[kind] + 1 : 1;
    case (kind)
      REC_ACK: begin
        int id = int'(record[2*64+:16]);
        if (acks.exists(id)) $error("second ACK for command %0d: %s", id, record_name(record));
        else if (!pushed_opcode.exists(id)) $error("ACK for command %0d that was never pushed", id);
        else if (pushed_opcode[id] != int'(record[2*64+16+:8]))
          $error(
              "ACK for command %0d names opcode %h, pushed %h",
              id,
              record[2*64+16+:8],
              pushed_opcode[id]
          );
        acks[id] = record;
      end
      REC_DUMP:  dumps[record_channel(record)].push_back(record);
      REC_SWAP:  swaps[record_channel(record)].push_back(record);
      REC_LATCH: latches.push_back(record);
      REC_SYNC:  syncs[record_channel(record)].push_back(record);
      REC_OVERFLOW: begin
        overflow_total += record_beat(record, 2);
      end
      default:   ;
    endcase
    ->record_seen;
  endfunction

  // Records lost to a write error keep their sequence numbers, so they leave a hole that the
  // next OVERFLOW record must cover. Drops behind a full FIFO take no number.
  local function void check_sequence(bit [511:0] record);
    int unsigned seq = record_seq(record);
    if (seq_known && seq != next_seq) begin
      int unsigned hole = seq - next_seq;
      if (hole >= 32'h8000_0000 || !write_error_expected)
        $error("sequence %0d after %0d: %s", seq, next_seq - 1, record_name(record));
      else sequence_hole += longint'(hole);
    end
    if (record_type(record) == REC_OVERFLOW) begin
      if (longint'(record_beat(record, 2)) < longint'(sequence_hole))
        $error(
            "OVERFLOW record counts %0d drops, %0d sequence numbers were skipped before it",
            record_beat(
                record, 2
            ),
            sequence_hole
        );
      sequence_hole = 0;
    end
    seq_known = 1;
    next_seq  = seq + 1;
  endfunction

  // End of test

  task automatic drain(int unsigned quiet_cycles = 4000);
    int unsigned stable = 0;
    int unsigned previous = consumed;
    longint unsigned limit = cycle + 400_000;
    while (stable < 3 && cycle < limit) begin
      core_cycles(quiet_cycles);
      if (consumed == previous) stable++;
      else stable = 0;
      previous = consumed;
    end
    if (stable < 3) $error("ring never went quiet");
  endtask

  // STOP every channel and give the model two more blocks past the last record, then stop the
  // samples and read out the ring
  task automatic stop_all();
    bit [31:0] args[6];
    bit [511:0] ack;
    int channels[$];
    foreach (running[c]) channels.push_back(c);
    foreach (channels[k]) begin
      args = '{default: 0};
      args[0] = 32'(channels[k]);
      command(OP_STOP, args, ACK_OK, ack, $sformatf("STOP channel %0d at the end", channels[k]));
    end
  endtask

  task automatic finish();
    bit [31:0] drop_count;
    stop_all();
    if (fe.enable) wait_samples(4 * 1024);
    fe.enable = 0;
    core_cycles(3 * 10240);
    drain();
    foreach (pushed_opcode[id])
      if (!acks.exists(id) && overflow_total == 0 && !write_error_expected)
        $error("command %0d (opcode %h) never acknowledged", id, pushed_opcode[id]);
    read_reg(RegDropCount, drop_count);
    if (sequence_hole != 0)
      $error("%0d sequence numbers skipped and no OVERFLOW record after them", sequence_hole);
    if (longint'(drop_count) != longint'(overflow_total))
      $error("DROP_COUNT is %0d but OVERFLOW records account for %0d", drop_count, overflow_total);
    model.final_check();
  endtask

  function void summary();
    string line = "records:";
    foreach (type_count[k]) line = {line, $sformatf(" %s %0d", type_name(k), type_count[k])};
    $display("%s", line);
    $display("samples accepted %0d, blocks %0d, bursts %0d, max outstanding %0d",
             fe.samples_accepted, fe.blocks_pushed, memory.burst_count, memory.max_outstanding);
  endfunction

  // Lock check

  // Settings of a channel's task that the lock check needs
  function void note_task(int channel, int descriptor, ppy_tb_signal signal, int d1, int d2,
                          int tcoh);
    lock_signal[channel] = signal;
    lock_spc[channel] = descriptor_spc[descriptor];
    note_settings(channel, d1, d2, tcoh);
  endfunction

  function void note_settings(int channel, int d1, int d2, int tcoh);
    lock_early[channel] = d1;
    lock_very_early[channel] = d2;
    lock_tcoh[channel] = tcoh;
  endfunction

  // Magnitude of the code autocorrelation at an offset in chips, for a random code. Chips of
  // other indices are uncorrelated, so only the overlap of one chip pulse with itself counts.
  function real code_correlation(real offset, int modulation);
    localparam int Steps = 1200;
    real total[2] = '{0.0, 0.0};
    real tau = offset < 0.0 ? -offset : offset;
    int shift = int'(tau * Steps);
    if (shift >= Steps) return 0.0;
    for (int k = 0; k + shift < Steps; k++) begin
      // BOC(1,1) and BOC(6,1) pulses
      bit a_boc1 = (2 * k) / Steps == 1;
      bit b_boc1 = (2 * (k + shift)) / Steps == 1;
      bit a_boc6 = ((12 * k) / Steps) % 2 == 1;
      bit b_boc6 = ((12 * (k + shift)) / Steps) % 2 == 1;
      total[0] += (a_boc1 == b_boc1) ? 1.0 : -1.0;
      total[1] += (a_boc6 == b_boc6) ? 1.0 : -1.0;
    end
    case (modulation)
      MOD_BOC11: return total[0] / Steps;
      MOD_TMBOC: return (29.0 * total[0] + 4.0 * total[1]) / (33.0 * Steps);
      default:   return real'(Steps - shift) / Steps;
    endcase
  endfunction

  // Mean of the squared sample level after the front end's quantizer, by numerical integration
  function real level_power();
    real sigma2 = fe.noise_sigma * fe.noise_sigma;
    real sigma;
    real step;
    real total = 0.0;
    foreach (fe.signals[n]) sigma2 += 0.5 * fe.signals[n].amplitude * fe.signals[n].amplitude;
    sigma = $sqrt(sigma2);
    step  = sigma / 200.0;
    for (real x = -10.0 * sigma; x < 10.0 * sigma; x += step) begin
      real level;
      real absolute = x < 0.0 ? -x : x;
      if (fe.two_bit) level = absolute >= 2.0 ? 3.0 : 1.0;
      else begin
        int magnitude = int'($floor(absolute / 2.0));
        if (magnitude > 7) magnitude = 7;
        level = 2.0 * magnitude + 1.0;
      end
      total += level * level * $exp(-0.5 * x * x / sigma2) * step;
    end
    return total / $sqrt(2.0 * 3.141592653589793 * sigma2);
  endfunction

  // Lock check on the tap magnitudes averaged over the last count dumps, plus the code phase
  // against the generator.
  //
  // Magnitudes are taken in units of the noise RMS of one dump's complex sum, whose power is the
  // interval's samples times twice the mean squared level times the mean of cos^2 + sin^2 of
  // the carrier table. A tap whose replica matches the signal with amplitude a has a Rician
  // magnitude with mean between sqrt(rho) a and sqrt(1 + rho a^2) and variance below 1/2, where
  // rho = C/N0 T comes from the generator. The prompt is taken 1.5 dB below that for
  // quantization, the carrier table and phase jitter, and with a code error of up to 0.1 chip
  // (0.05 chip for BOC and TMBOC, whose peak is three times as steep) plus half a sample,
  // because a replica whose chip edges fall on the sample grid moves by whole samples. Every
  // threshold sits five standard deviations of the average below the prompt's worst mean and
  // above the other tap's best mean, so a channel that tracks fails it with a probability below
  // 3e-7. A check that cannot separate a tracking channel from noise with this many dumps is an
  // error of the test.
  function void check_lock(int channel, int count, string what);
    localparam real Sigmas = 5.0;
    localparam real LossDb = 1.5;
    ppy_tb_signal signal;
    real tables = 0.0;
    real noise;
    real rho;
    real error;
    real spread;
    real floor_level;
    real magnitude[NUM_TAPS];
    real offsets[NUM_TAPS];
    int modulation;
    int length;
    int n = dumps.exists(channel) ? dumps[channel].size() : 0;
    if (!lock_signal.exists(channel)) begin
      $error("%s: channel %0d has no task for the lock check", what, channel);
      return;
    end
    if (n < count || count < 1) begin
      $error("%s: channel %0d has %0d dumps, expected at least %0d", what, channel, n, count);
      return;
    end
    signal = lock_signal[channel];
    modulation = signal.modulation;
    length = signal.code.size();
    error = (modulation == MOD_BPSK ? 0.1 : 0.05) + 0.5 / lock_spc[channel];
    for (int k = 0; k < 32; k++) begin
      real c = real'(carrier_cos(5'(k)));
      real q = real'(carrier_sin(5'(k)));
      tables += (c * c + q * q) / 32.0;
    end
    noise = real'(lock_tcoh[channel]) * length * lock_spc[channel] * 2.0 * level_power() * tables;
    rho = signal.amplitude * signal.amplitude * real'(lock_tcoh[channel]) * length *
        lock_spc[channel] / (2.0 * fe.noise_sigma * fe.noise_sigma);
    spread = Sigmas * $sqrt(0.5 / count);

    // Magnitudes averaged over the dumps, in noise units
    foreach (magnitude[tap]) begin
      magnitude[tap] = 0.0;
      for (int k = n - count; k < n; k++)
      magnitude[tap] += $sqrt(tap_power(dumps[channel][k], tap) / noise);
      magnitude[tap] = magnitude[tap] / count;
    end

    // The prompt's worst mean against noise alone
    begin
      real low = 1.0;
      for (real x = -error; x <= error + 1e-9; x += error / 10.0)
      if (code_correlation(x, modulation) < low) low = code_correlation(x, modulation);
      if (low < 0.0) low = 0.0;
      floor_level = $sqrt(rho * (10.0 ** (-LossDb / 10.0))) * low - spread;
    end
    if (floor_level < 0.886 + spread) begin
      $error("%s: channel %0d, %0d dumps at C/N0 T = %.1f cannot separate lock from noise", what,
             channel, count, rho);
      return;
    end
    if (magnitude[TAP_P] < floor_level)
      $error(
          "%s: channel %0d prompt magnitude %.2f over %0d dumps, at least %.2f when locked",
          what,
          channel,
          magnitude[TAP_P],
          count,
          floor_level
      );

    // Each other tap against the prompt
    offsets[TAP_VE] = real'(lock_very_early[channel]) / lock_spc[channel];
    offsets[TAP_E]  = real'(lock_early[channel]) / lock_spc[channel];
    offsets[TAP_L]  = offsets[TAP_E];
    offsets[TAP_VL] = offsets[TAP_VE];
    foreach (offsets[tap]) begin
      real high = 0.0;
      real ratio;
      if (tap == TAP_P) continue;
      for (real x = offsets[tap] - error; x <= offsets[tap] + error + 1e-9; x += error / 10.0) begin
        real r = code_correlation(x, modulation);
        if (r < 0.0) r = -r;
        if (r > high) high = r;
      end
      ratio = floor_level / ($sqrt(1.0 + rho * high * high) + spread);
      if (magnitude[TAP_P] <= ratio * magnitude[tap])
        $error(
            "%s: channel %0d tap %0d magnitude %.2f against prompt %.2f over %0d dumps, the \
prompt must exceed %.3f times it",
            what,
            channel,
            tap,
            magnitude[tap],
            magnitude[TAP_P],
            count,
            ratio
        );
    end

    // Every one of these epochs lies where the generator has its code epoch
    for (int k = n - count; k < n; k++) begin
      longint unsigned t = record_time(dumps[channel][k]);
      real phase = signal.code_phase(fe.time_of(t));
      real sample = 1.0 / lock_spc[channel];
      if (phase > length / 2.0) phase -= length;
      if (phase < -(2.0 * error) || phase > sample + 2.0 * error)
        $error(
            "%s: channel %0d dump at %0d closes %.3f chips from the signal's code epoch",
            what,
            channel,
            t,
            phase
        );
    end
  endfunction
endclass
