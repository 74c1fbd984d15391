// Top-level tests, one class each, chosen by +test=NAME

virtual class ppy_tb_test;
  ppy_tb_env env;
  ppy_tb_rng rng;

  // Signal parameters of the three bands
  localparam real L5ChipRate = 10.23e6;
  localparam real L5Carrier = 1176.45e6;
  localparam real L1ChipRate = 1.023e6;
  localparam real L1Carrier = 1575.42e6;
  localparam bit [32:0] TmbocMask = 33'h0_2000_0051;
  localparam int DescL5 = 0;
  localparam int DescE1 = 1;
  localparam int DescL1c = 2;
  localparam int DescFixed = 3;

  // A 1,023-chip period at 50 dB-Hz has C/N0 T = 10, so the lock check needs this many dumps
  localparam int ShortCodeLockDumps = 40;

  function new(ppy_tb_env test_env);
    env = test_env;
    rng = new(env.seed ^ 64'h7e57);
  endfunction

  pure virtual task body();

  virtual function longint unsigned cycle_budget();
    return 2_000_000;
  endfunction

  // Checks that need the model's final accounting
  virtual function void after_finish();
  endfunction

  task automatic run();
    env.cycle_limit = cycle_budget();
    env.reset_all();
    env.setup_ring(40'h12_3456_0000 + 40'(64 * rng.below(1024)), 8);
    body();
    env.finish();
    after_finish();
  endtask

  function void random_code(ref bit code[], input int length);
    code = new[length];
    foreach (code[k]) code[k] = rng.below(2) == 1;
  endfunction

  // Slots of 2,048 chips taken by a code of this length
  function int slots_for(int length);
    return (length + 2047) / 2048;
  endfunction

  function real amplitude_for(real cn0_dbhz);
    real sigma = env.fe.noise_sigma;
    return $sqrt((10.0 ** (cn0_dbhz / 10.0)) * 2.0 * sigma * sigma / SampleRateHz);
  endfunction

  // Signal whose code epoch falls exactly at sample epoch_sample
  function ppy_tb_signal make_signal(const ref bit code[], input int modulation, real chip_rate,
                                     real rf_hz, real if_hz, real doppler_hz, real cn0_dbhz,
                                     longint unsigned epoch_sample);
    ppy_tb_signal signal = new();
    real epoch_chips;
    signal.code = code;
    signal.modulation = modulation;
    signal.boc_mask = TmbocMask;
    signal.chip_rate_hz = chip_rate;
    signal.rf_hz = rf_hz;
    signal.if_hz = if_hz;
    signal.doppler_hz = doppler_hz;
    signal.phase_at_zero = rng.uniform();
    signal.amplitude = amplitude_for(cn0_dbhz);
    epoch_chips = signal.code_chips(env.fe.time_of(epoch_sample));
    signal.chips_at_zero = -epoch_chips;
    return signal;
  endfunction

  task automatic setup_bands();
    env.set_descriptor(DescL5, 4, MOD_BPSK, 0, L5ChipRate, 1.5e6, L5Carrier);
    env.set_descriptor(DescE1, 40, MOD_BOC11, 1, L1ChipRate, -2.3e6, L1Carrier, L1ChipRate);
    env.set_descriptor(DescL1c, 40, MOD_TMBOC, 1, L1ChipRate, 3.1e6, L1Carrier, L1ChipRate);
    env.set_descriptor(DescFixed, 4, MOD_BPSK, 0, L5ChipRate, 0.7e6, 0.0);
    env.set_boc_mask(TmbocMask);
  endtask

  task automatic wait_dumps(int channel, int count, longint unsigned timeout);
    longint unsigned limit = env.cycle + timeout;
    while (env.cycle < limit && (!env.dumps.exists(
        channel
    ) || env.dumps[channel].size() < count))
      @(posedge env.core_vif.clk);
  endtask

  // The block being received at the push has not started processing, the one before may have
  function bit latch_time_ok(longint unsigned t, longint unsigned pushed);
    longint unsigned earliest = pushed >= 1024 ? 1024 * (pushed / 1024 - 1) : 0;
    return t % 1024 == 0 && t >= earliest && t <= pushed + 4096;
  endfunction

  function bit [31:0] common_word5(int tcoh, int pll_bw, int fll_bw, int dll_bw);
    return {8'(dll_bw), 8'(fll_bw), 8'(pll_bw), 8'(tcoh)};
  endfunction

  // A 1,023-chip code at 10.23 Mcps has a 4,092-sample period, so dumps at tcoh 1 come every
  // four blocks. Descriptor 3 has no carrier aiding, which keeps the epochs where they were put.
  function ppy_tb_signal short_signal(const ref bit code[], input longint unsigned epoch_sample,
                                      real doppler_hz);
    return make_signal(code, MOD_BPSK, L5ChipRate, 0.0, 0.7e6, doppler_hz, 50.0, epoch_sample);
  endfunction

  // Chip edges half a sample off the sample grid, so a small DLL step never moves an edge by a
  // whole sample. The replica wraps on epoch_sample.
  function ppy_tb_signal centred_signal(const ref bit code[], input longint unsigned epoch_sample,
                                        real doppler_hz);
    ppy_tb_signal signal = short_signal(code, epoch_sample, doppler_hz);
    signal.chips_at_zero += 0.125;
    return signal;
  endfunction

  function longint unsigned last_dump_time(int channel);
    if (!env.dumps.exists(channel) || env.dumps[channel].size() == 0) return 0;
    return record_time(env.dumps[channel][$]);
  endfunction
endclass

// Identification registers, ring set-up and the rejections that need no channel
class ppy_tb_test_smoke extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  task automatic body();
    bit [ 31:0] args [6];
    bit [ 31:0] data;
    bit [511:0] ack;
    env.expect_reg(RegId, IdValue);
    env.expect_reg(RegVersion, VersionValue);
    env.expect_reg(RegParams, 32'(env.num_channels) | (32'(env.num_lanes) << 8), 32'h00ff_ffff);
    env.expect_reg(RegCmdPush, 0);

    // Unmapped and reserved addresses
    env.read_reg(16'h0200, data, RespSlvErr);
    if (data != 0) $error("unmapped read returned %h", data);
    env.write_reg(16'h0204, 32'hdead_beef, RespSlvErr);
    env.expect_reg(16'h0114, 0);
    env.expect_reg(16'h011c + 16'(32 * 7), 0);

    // Ring set-up reads back
    env.expect_reg(RegRingBaseLo, env.ring_base[31:0]);
    env.expect_reg(RegRingBaseHi, {24'd0, env.ring_base[39:32]});
    env.expect_reg(RegRingSizeLog2, env.ring_size_log2);
    env.expect_reg(RegRingCtrl, 1, 32'h1);
    env.write_reg(RegIrqMask, 32'h7f);

    setup_bands();

    // STOP on an idle channel
    args = '{default: 0};
    args[0] = 32'(rng.below(env.num_channels));
    env.command(OP_STOP, args, ACK_BAD_STATE, ack, "STOP on an idle channel");
    env.expect_reg(RegIrqStatus, 32'(1 << IrqCmdRejected), 32'(1 << IrqCmdRejected));
    if (env.core_vif.irq !== 1) $error("irq low with CMD_REJECTED set and enabled");
    env.write_reg(RegIrqStatus, 32'(1 << IrqCmdRejected));
    env.expect_reg(RegIrqStatus, 0, 32'(1 << IrqCmdRejected));

    // Opcodes the block does not have
    env.command(8'h08, args, ACK_BAD_OPCODE, ack, "opcode 08");
    env.command(8'hff, args, ACK_BAD_OPCODE, ack, "opcode ff");
    env.command(8'h00, args, ACK_BAD_OPCODE, ack, "opcode 00");

    // An ACQ with no bins, and an ABORT with nothing to abort
    args[0] = {2'd0, 2'd1, 8'd5, 1'b0, 3'(DescL5), 16'h0005};
    args[1] = {8'd1, 8'd4, 2'd0, 14'd10230};
    env.command(OP_ACQ, args, ACK_BAD_SEARCH, ack, "ACQ with no bins");
    env.command(OP_ABORT, args, ACK_OK, ack, "ABORT");

    // SYNC on an idle channel
    args[0] = 0;
    args[1] = {1'b0, 3'd2, 1'b0, 11'd20, 6'd0, 10'd40};
    env.command(OP_SYNC, args, ACK_BAD_STATE, ack, "SYNC on an idle channel");
    args = '{default: 0};
    args[0] = {20'd0, 1'b1, 3'(DescL5), 2'd0, 6'd1};
    args[2] = 32'h0000_0005;
    args[5] = common_word5(1, 80, 0, 8);
    env.command(OP_TRK, args, ACK_TAG_NOT_FOUND, ack, "TRK from an ACQ tag");

    // LATCH with nothing running is still acknowledged
    args = '{default: 0};
    args[0] = 32'hffff_ffff;
    args[1] = 32'h0000_ffff;
    env.command(OP_LATCH, args, ACK_OK, ack, "LATCH with no running channel");

    // Command status names the last push
    env.expect_reg(RegCmdStatus, 32'(env.next_cmd_id - 1) << 16, 32'hffff_0000);
  endtask
endclass

// One L5 BPSK(10) channel with an NH20 overlay, tracked for several periods
class ppy_tb_test_l5_track extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 4_500_000;
  endfunction

  task automatic body();
    bit code[];
    bit overlay[];
    ppy_tb_signal signal;
    longint unsigned start;
    int channel = rng.below(env.num_channels);
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 10230);
    env.load_code(0, code);
    signal = make_signal(code, MOD_BPSK, L5ChipRate, L5Carrier, 1.5e6, 1834.7, 50.0,
                         env.fe.core_time + 6000);
    random_code(overlay, 20);
    signal.secondary = overlay;
    signal.doppler_rate_hz_s = -25.0;
    env.fe.signals.push_back(signal);
    env.track(channel, DescL5, signal, 0, 2, 4, 1, 120, 40, 8, start);
    wait_dumps(channel, 4, 3_000_000);
    env.check_lock(channel, 3, "L5 BPSK(10)");
  endtask
endclass

// One E1 BOC(1,1) pilot channel in 2-bit mode
class ppy_tb_test_e1_boc extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 5_000_000;
  endfunction

  task automatic body();
    bit code[];
    ppy_tb_signal signal;
    longint unsigned start;
    int channel = rng.below(env.num_channels);
    setup_bands();
    env.set_ctrl(1, 1);
    random_code(code, 4092);
    env.load_code(7, code);
    signal = make_signal(code, MOD_BOC11, L1ChipRate, L1Carrier, -2.3e6, -2210.0, 50.0,
                         env.fe.core_time + 6000);
    env.fe.signals.push_back(signal);
    env.track(channel, DescE1, signal, 7, 4, 8, 1, 80, 0, 8, start);
    wait_dumps(channel, 2, 4_000_000);
    env.check_lock(channel, 2, "E1 BOC(1,1)");
  endtask
endclass

// L1C TMBOC pilot: one 10 ms period with a LATCH in the middle of the overlay bit
class ppy_tb_test_l1c_tmboc extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 6_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit overlay[];
    bit [31:0] args[6];
    bit [511:0] ack;
    ppy_tb_signal signal;
    longint unsigned start;
    longint unsigned epoch;
    longint unsigned latch_pushed;
    int channel = rng.below(env.num_channels);
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 10230);
    env.load_code(20, code);
    epoch  = env.fe.core_time + 6000;
    signal = make_signal(code, MOD_TMBOC, L1ChipRate, L1Carrier, 3.1e6, 950.0, 50.0, epoch);
    random_code(overlay, 1800);
    signal.secondary = overlay;
    env.fe.signals.push_back(signal);
    env.track(channel, DescL1c, signal, 20, 2, 4, 1, 80, 0, 4, start);

    // Latch about half way through the first overlay bit
    while (env.fe.core_time < epoch + 200_000) @(posedge env.fe_vif.clk);
    args = '{default: 0};
    args[0] = 32'(1) << channel;
    latch_pushed = env.fe.core_time;
    env.command(OP_LATCH, args, ACK_OK, ack, "LATCH inside a 10 ms bit");
    wait_dumps(channel, 1, 2_500_000);
    env.check_lock(channel, 1, "L1C TMBOC");
    if (env.latches.size() != 1) begin
      $error("%0d LATCH records for one latched channel", env.latches.size());
    end else begin
      longint unsigned t = record_time(env.latches[0]);
      if (!latch_time_ok(t, latch_pushed))
        $error("LATCH at sample %0d, pushed at %0d", t, latch_pushed);
    end
  endtask
endclass

// Every channel tracking its own L5 signal, spacings up to the 31-sample limit
class ppy_tb_test_all_channels extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 3_000_000 + 200_000 * longint'(env.num_channels);
  endfunction

  task automatic body();
    bit codes[8][];
    ppy_tb_signal signals[$];
    longint unsigned start;
    bit [31:0] data;
    setup_bands();
    env.set_ctrl(0, 1);
    for (int k = 0; k < 8; k++) begin
      random_code(codes[k], 10230);
      env.load_code(5 * k, codes[k]);
    end
    for (int c = 0; c < env.num_channels; c++) begin
      ppy_tb_signal signal = make_signal(
          codes[c%8],
          MOD_BPSK,
          L5ChipRate,
          L5Carrier,
          1.5e6,
          real'(rng.range(
              -4000, 4000
          )),
          47.0,
          env.fe.core_time + 4000 + 64'(rng.below(
              20000))
      );
      signals.push_back(signal);
      env.fe.signals.push_back(signal);
    end
    foreach (signals[c]) begin
      int d1 = 1 + c % 3;
      int d2 = (c % 4 == 3) ? 31 : d1 + 2;
      env.track(c, DescL5, signals[c], 5 * (c % 8), d1, d2, 1, 120, 40, 8, start);
    end
    for (int c = 0; c < env.num_channels; c++) wait_dumps(c, 5, 2_500_000);
    for (int c = 0; c < env.num_channels; c++)
      env.check_lock(c, 4, $sformatf("channel %0d of %0d", c, env.num_channels));

    // Correlator load against the 7,000-clock block budget
    env.read_reg(RegBlockClocks, data);
    $display("load: %0d channels, last block %0d core clocks", env.num_channels, data[13:0]);
    $display("load: max block clocks %0d of 10,240 (budget 7,000)", data[29:16]);
    if (data[29:16] == 0 || data[29:16] > BLOCK_BUDGET_CLOCKS)
      $error(
          "largest block takes %0d core clocks, the budget is %0d", data[29:16], BLOCK_BUDGET_CLOCKS
      );
  endtask
endclass

// Code epochs placed at every position of the eight-sample group and on the block edges
class ppy_tb_test_code_wrap extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 4_000_000;
  endfunction

  task automatic body();
    bit code[];
    ppy_tb_signal signals[$];
    longint unsigned planned[$];
    longint unsigned start;
    longint unsigned epoch_block;
    int offsets[8] = '{0, 1023, 161, 322, 483, 644, 805, 966};
    int channels = env.num_channels < 8 ? env.num_channels : 8;
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 10230);
    env.load_code(3, code);

    // Descriptor 3 has no carrier aiding, so the code rate is exactly a quarter chip a sample
    epoch_block = env.fe.core_time / 1024 + 16;
    for (int c = 0; c < channels; c++) begin
      longint unsigned epoch = 1024 * epoch_block + 64'(offsets[c]);
      ppy_tb_signal signal = make_signal(
          code, MOD_BPSK, L5ChipRate, 0.0, 0.7e6, real'(rng.range(-900, 900)), 52.0, epoch
      );
      signals.push_back(signal);
      planned.push_back(epoch);
      env.fe.signals.push_back(signal);
    end
    foreach (signals[c]) begin
      env.track(c, DescFixed, signals[c], 3, 2, 4, 1, 120, 0, 4, start);
      if (start >= epoch_block)
        $error(
            "channel %0d starts at block %0d, after its planned epoch block %0d",
            c,
            start,
            epoch_block
        );
    end
    for (int c = 0; c < channels; c++) wait_dumps(c, 2, 2_500_000);

    // The first interval runs from the planned epoch to the next one, before any loop update
    for (int c = 0; c < channels; c++) begin
      if (env.dumps.exists(c) && env.dumps[c].size() > 0) begin
        longint unsigned t = record_time(env.dumps[c][0]);
        if (t != planned[c] + 40920)
          $error(
              "channel %0d: first dump closes at sample %0d, expected %0d (epoch at %0d)",
              c,
              t,
              planned[c] + 40920,
              planned[c]
          );
        else
          $display(
              "channel %0d: epochs at group position %0d, block offset %0d then %0d",
              c,
              planned[c] % 8,
              planned[c] % 1024,
              t % 1024
          );
      end
      env.check_lock(c, 2, $sformatf("code wrap channel %0d", c));
    end
  endtask
endclass

// Every TRK, RECFG and STOP status of the specification, and the order of the checks
class ppy_tb_test_field_checks extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 3_000_000;
  endfunction

  bit [31:0] base[6];

  function void trk(output bit [31:0] args[6], input int channel, int descriptor, int slot,
                    int length, int chip, int d1, int d2, int tcoh, int pll, int fll, int dll,
                    longint unsigned reference_time, int doppler_hz = 0);
    args[0] = {8'd0, 8'(slot), 4'd0, 1'b0, 3'(descriptor), 2'd0, 6'(channel)};
    args[1] = {3'd0, 5'(d2), 3'd0, 5'(d1), 2'd0, 14'(length)};
    args[2] = {14'(chip), 18'd0};
    args[3] = hz_to_word(real'(doppler_hz));
    args[4] = reference_time[31:0];
    args[5] = common_word5(tcoh, pll, fll, dll);
  endfunction

  function void recfg(output bit [31:0] args[6], input int channel, bit secondary_epoch, int d1,
                      int d2, int tcoh, int pll, int fll, int dll);
    args = '{default: 0};
    args[0] = {23'd0, secondary_epoch, 2'd0, 6'(channel)};
    args[1] = {3'd0, 5'(d2), 3'd0, 5'(d1), 16'd0};
    args[5] = common_word5(tcoh, pll, fll, dll);
  endfunction

  task automatic body();
    bit code[];
    bit [31:0] args[6];
    bit [511:0] ack;
    ppy_tb_signal signal;
    longint unsigned start;
    longint unsigned now;
    int n = env.num_channels;
    int idle = 1;
    int running = 0;
    bit [31:0] limit_doppler;
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 10230);
    env.load_code(0, code);
    env.set_descriptor(5, 0, MOD_BPSK, 0, L5ChipRate, 0.0, L5Carrier);
    env.set_descriptor(6, 4, MOD_BPSK, 0, 0.0, 0.0, L5Carrier);
    env.write_reg(16'(desc_addr(7, 0)), 32'd4);
    env.write_reg(16'(desc_addr(7, 1)), 32'h7fff_ffff);
    env.write_reg(16'(desc_addr(7, 3)), 32'h0800_0000);

    // Largest Doppler word that leaves the L5 code rate at 2^30, which is 256 x 2^22. One more
    // adds 1 to the rate.
    limit_doppler = 32'(((64'd1 << 32) - 1) / env.model.desc_ratio[DescL5]);
    if (env.model.desc_chip_rate[DescL5] != 32'h4000_0000)
      $error("L5 chip rate word 0x%08x, the rate limit cases need 0x4000_0000",
             env.model.desc_chip_rate[DescL5]);

    signal = make_signal(code, MOD_BPSK, L5ChipRate, L5Carrier, 1.5e6, 700.0, 50.0,
                         env.fe.core_time + 5000);
    env.fe.signals.push_back(signal);
    env.track(running, DescL5, signal, 0, 2, 4, 1, 120, 40, 8, start);
    now = env.fe.core_time - 1;

    // TRK, one failing field at a time
    trk(args, n, DescL5, 0, 10230, 5, 2, 4, 1, 80, 0, 8, now);
    env.command(OP_TRK, args, ACK_BAD_CHANNEL, ack, "TRK channel NUM_CHANNELS");
    trk(args, 63, DescL5, 0, 10230, 5, 2, 4, 1, 80, 0, 8, now);
    env.command(OP_TRK, args, ACK_BAD_CHANNEL, ack, "TRK channel 63");
    trk(args, idle, 5, 0, 10230, 5, 2, 4, 1, 80, 0, 8, now);
    env.command(OP_TRK, args, ACK_BAD_DESCRIPTOR, ack, "TRK descriptor with 0 samples per chip");
    trk(args, idle, DescL5, 0, 10230, 5, 2, 4, 1, 80, 0, 8, now);
    args[0][11] = 1;
    args[2] = 32'h0000_0009;
    env.command(OP_TRK, args, ACK_TAG_NOT_FOUND, ack, "TRK from an unknown tag");
    trk(args, idle, DescL5, 0, 0, 0, 2, 4, 1, 80, 0, 8, now);
    env.command(OP_TRK, args, ACK_BAD_CODE, ack, "TRK length 0");
    trk(args, idle, DescL5, 255, 4092, 0, 2, 4, 1, 80, 0, 8, now);
    env.command(OP_TRK, args, ACK_BAD_CODE, ack, "TRK code past the end of the table");
    trk(args, idle, DescL5, 0, 10230, 10230, 2, 4, 1, 80, 0, 8, now);
    env.command(OP_TRK, args, ACK_BAD_CODE, ack, "TRK chip equal to the length");
    trk(args, idle, DescL5, 0, 10230, 5, 5, 4, 1, 80, 0, 8, now);
    env.command(OP_TRK, args, ACK_BAD_SPACING, ack, "TRK d1 above d2");
    trk(args, idle, DescL5, 0, 10230, 5, 2, 4, 0, 0, 0, 0, now);
    env.command(OP_TRK, args, ACK_BAD_TCOH, ack, "TRK tcoh 0");
    trk(args, idle, DescL5, 0, 10230, 5, 2, 4, 101, 8, 0, 8, now);
    env.command(OP_TRK, args, ACK_BAD_TCOH, ack, "TRK tcoh_samples 4,132,920");
    trk(args, idle, DescL5, 0, 10230, 5, 2, 4, 20, 201, 0, 8, now);
    env.command(OP_TRK, args, ACK_BAD_BANDWIDTH, ack, "TRK PLL bandwidth product above limit");
    trk(args, idle, DescL5, 0, 10230, 5, 2, 4, 20, 80, 201, 8, now);
    env.command(OP_TRK, args, ACK_BAD_BANDWIDTH, ack, "TRK FLL bandwidth product above limit");
    trk(args, idle, DescL5, 0, 10230, 5, 2, 4, 20, 80, 0, 201, now);
    env.command(OP_TRK, args, ACK_BAD_BANDWIDTH, ack, "TRK DLL bandwidth product above limit");
    trk(args, idle, 6, 0, 10230, 5, 2, 4, 1, 80, 0, 8, now);
    env.command(OP_TRK, args, ACK_BAD_RATE, ack, "TRK code rate 0");
    trk(args, idle, 7, 0, 10230, 5, 2, 4, 1, 80, 0, 8, now, 5000);
    env.command(OP_TRK, args, ACK_BAD_RATE, ack, "TRK code rate 2^31 or more");
    trk(args, idle, DescL5, 0, 232, 5, 2, 4, 1, 80, 0, 8, now);
    env.command(OP_TRK, args, ACK_BAD_RATE, ack, "TRK 232-chip code, a period of 928 samples");
    trk(args, idle, DescL5, 0, 256, 5, 2, 4, 1, 80, 0, 8, now);
    args[3] = limit_doppler + 1;
    env.command(OP_TRK, args, ACK_BAD_RATE, ack, "TRK code rate len x 2^22 + 1");
    trk(args, idle, DescL5, 0, 10230, 5, 2, 4, 1, 80, 0, 8, env.fe.core_time + 100_000);
    env.command(OP_TRK, args, ACK_BAD_REF_TIME, ack, "TRK reference in the future");

    // Two failing fields: the earlier check wins
    trk(args, n, DescL5, 0, 10230, 5, 5, 4, 1, 80, 0, 8, now);
    env.command(OP_TRK, args, ACK_BAD_CHANNEL, ack, "TRK bad channel and spacing");
    trk(args, idle, 5, 0, 0, 0, 2, 4, 1, 80, 0, 8, now);
    env.command(OP_TRK, args, ACK_BAD_DESCRIPTOR, ack, "TRK bad descriptor and code");
    trk(args, idle, DescL5, 0, 0, 0, 5, 4, 1, 80, 0, 8, now);
    env.command(OP_TRK, args, ACK_BAD_CODE, ack, "TRK bad code and spacing");
    trk(args, idle, DescL5, 0, 10230, 5, 5, 4, 0, 80, 0, 8, now);
    env.command(OP_TRK, args, ACK_BAD_SPACING, ack, "TRK bad spacing and tcoh");
    trk(args, idle, DescL5, 0, 10230, 5, 2, 4, 101, 255, 0, 8, now);
    env.command(OP_TRK, args, ACK_BAD_TCOH, ack, "TRK bad tcoh and bandwidth");
    trk(args, idle, 6, 0, 10230, 5, 2, 4, 20, 201, 0, 8, now);
    env.command(OP_TRK, args, ACK_BAD_BANDWIDTH, ack, "TRK bad bandwidth and rate");
    trk(args, idle, 6, 0, 10230, 5, 2, 4, 1, 80, 0, 8, env.fe.core_time + 100_000);
    env.command(OP_TRK, args, ACK_BAD_RATE, ack, "TRK bad rate and reference");

    // None of that started the idle channel
    args = '{default: 0};
    args[0] = 32'(idle);
    env.command(OP_STOP, args, ACK_BAD_STATE, ack, "STOP after rejected TRKs");

    // Limits themselves are accepted
    now = env.fe.core_time - 1;
    trk(args, idle, DescL5, 0, 256, 5, 2, 4, 1, 80, 0, 8, now);
    args[3] = limit_doppler;
    env.command(OP_TRK, args, ACK_OK, ack, "TRK code rate exactly len x 2^22");
    args = '{default: 0};
    args[0] = 32'(idle);
    env.command(OP_STOP, args, ACK_OK, ack, "STOP after TRK");
    trk(args, idle, DescL5, 254, 4096, 4095, 2, 4, 100, 40, 40, 40, now);
    env.command(OP_TRK, args, ACK_OK, ack, "TRK at the table end and tcoh_samples 4,092,000");
    args = '{default: 0};
    args[0] = 32'(idle);
    env.command(OP_STOP, args, ACK_OK, ack, "STOP after TRK");
    trk(args, idle, DescL5, 0, 10230, 5, 31, 31, 20, 200, 200, 200, now);
    env.command(OP_TRK, args, ACK_OK, ack, "TRK bandwidth product exactly at the limit");
    args = '{default: 0};
    args[0] = 32'(idle);
    env.command(OP_STOP, args, ACK_OK, ack, "STOP after TRK");
    env.command(OP_STOP, args, ACK_BAD_STATE, ack, "second STOP");
    args[0] = 32'(n);
    env.command(OP_STOP, args, ACK_BAD_CHANNEL, ack, "STOP channel NUM_CHANNELS");

    // RECFG, one failing field at a time, then pairs
    recfg(args, n, 0, 2, 4, 2, 80, 0, 8);
    env.command(OP_RECFG, args, ACK_BAD_CHANNEL, ack, "RECFG channel NUM_CHANNELS");
    recfg(args, idle, 0, 2, 4, 2, 80, 0, 8);
    env.command(OP_RECFG, args, ACK_BAD_STATE, ack, "RECFG idle channel");
    recfg(args, running, 0, 6, 4, 2, 80, 0, 8);
    env.command(OP_RECFG, args, ACK_BAD_SPACING, ack, "RECFG d1 above d2");
    recfg(args, running, 0, 2, 4, 0, 80, 0, 8);
    env.command(OP_RECFG, args, ACK_BAD_TCOH, ack, "RECFG tcoh 0");
    recfg(args, running, 0, 2, 4, 101, 8, 0, 8);
    env.command(OP_RECFG, args, ACK_BAD_TCOH, ack, "RECFG tcoh_samples above limit");
    recfg(args, running, 0, 2, 4, 20, 201, 0, 8);
    env.command(OP_RECFG, args, ACK_BAD_BANDWIDTH, ack, "RECFG bandwidth against the new tcoh");
    recfg(args, running, 1, 2, 4, 2, 80, 0, 8);
    env.command(OP_RECFG, args, ACK_NOT_WIPED, ack, "RECFG at a secondary epoch, not wiped");
    recfg(args, idle, 0, 6, 4, 0, 80, 0, 8);
    env.command(OP_RECFG, args, ACK_BAD_STATE, ack, "RECFG idle channel and bad fields");
    recfg(args, running, 1, 6, 4, 0, 80, 0, 8);
    env.command(OP_RECFG, args, ACK_BAD_SPACING, ack, "RECFG bad spacing, tcoh and condition");
    recfg(args, running, 1, 2, 4, 0, 80, 0, 8);
    env.command(OP_RECFG, args, ACK_BAD_TCOH, ack, "RECFG bad tcoh and condition");
    recfg(args, running, 1, 2, 4, 20, 201, 0, 8);
    env.command(OP_RECFG, args, ACK_BAD_BANDWIDTH, ack, "RECFG bad bandwidth and condition");

    // A good RECFG right after a dump, then a second one before the next epoch
    wait_dumps(running, 1, 2_500_000);
    wait_dumps(running, env.dumps[running].size() + 1, 500_000);
    recfg(args, running, 0, 3, 5, 1, 100, 20, 6);
    env.command(OP_RECFG, args, ACK_OK, ack, "RECFG");
    recfg(args, running, 0, 1, 6, 1, 90, 20, 6);
    env.command(OP_RECFG, args, ACK_OK_REPLACED, ack, "second RECFG before the swap");
    wait_dumps(running, env.dumps[running].size() + 2, 1_000_000);
    if (!env.swaps.exists(running) || env.swaps[running].size() != 1)
      $error("expected one SWAP on channel %0d after RECFG and its replacement", running);
  endtask
endclass

// RECFG at a code epoch with new tcoh and spacing, against a second run without it. The codes
// are 1,023 chips at the L5 rate (0.1 ms), so B makes about a dozen dumps and A three after its
// swap. The real L5 length is tracked in tb-l5_track and tb-all_channels.
class ppy_tb_test_recfg extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 7_000_000;
  endfunction

  localparam int Period = 4092;

  ppy_tb_signal signals[2];
  bit code_a[];
  bit code_b[];
  int channel_a;
  int channel_b;

  // Same samples, same commands at the same sample times; only the RECFG differs
  task automatic one_run(bit with_recfg, output bit [511:0] dumps_a[$],
                         output bit [511:0] dumps_b[$], output longint unsigned starts[2],
                         output bit [511:0] swap);
    bit [ 31:0] args[6];
    bit [511:0] ack;
    setup_bands();
    env.set_ctrl(0, 1);
    env.load_code(0, code_a);
    env.load_code(5, code_b);
    env.fe.signals.delete();
    env.fe.signals.push_back(signals[0]);
    env.fe.signals.push_back(signals[1]);
    while (env.fe.core_time < 6 * 1024 + 200) @(posedge env.fe_vif.clk);
    env.trk_args(args, channel_a, DescL5, signals[0], 0, 2, 4, 1, 120, 40, 8, 6 * 1024);
    env.command(OP_TRK, args, ACK_OK, ack, "TRK A");
    starts[0] = env.ack_start_block(ack);
    while (env.fe.core_time < 7 * 1024 + 200) @(posedge env.fe_vif.clk);
    env.trk_args(args, channel_b, DescL5, signals[1], 5, 3, 7, 1, 120, 40, 8, 7 * 1024);
    env.command(OP_TRK, args, ACK_OK, ack, "TRK B");
    starts[1] = env.ack_start_block(ack);

    // The RECFG goes in mid-block, well clear of A's epochs
    while (env.fe.core_time < 30 * 1024 + 300) @(posedge env.fe_vif.clk);
    if (with_recfg) begin
      args = '{default: 0};
      args[0] = 32'(channel_a);
      args[1] = {3'd0, 5'd6, 3'd0, 5'd3, 16'd0};
      args[5] = common_word5(2, 100, 30, 6);
      env.command(OP_RECFG, args, ACK_OK, ack, "RECFG A to tcoh 2");
    end
    while (env.fe.core_time < 60 * 1024 + 300) @(posedge env.fe_vif.clk);
    env.stop_all();
    env.wait_samples(4 * 1024);
    env.drain();
    dumps_a.delete();
    dumps_b.delete();
    if (env.dumps.exists(channel_a)) dumps_a = env.dumps[channel_a];
    if (env.dumps.exists(channel_b)) dumps_b = env.dumps[channel_b];
    swap = (env.swaps.exists(channel_a) && env.swaps[channel_a].size() > 0) ?
        env.swaps[channel_a][0] : '0;
  endtask

  // Everything but the sequence number
  function bit same_dump(bit [511:0] a, bit [511:0] b);
    return a[31:0] == b[31:0] && a[511:64] == b[511:64];
  endfunction

  task automatic body();
    bit [511:0] plain_a[$], plain_b[$], changed_a[$], changed_b[$];
    bit [511:0] swap, unused;
    longint unsigned plain_starts[2], changed_starts[2];
    longint unsigned swap_time;
    int compared = 0;
    channel_a = rng.below(env.num_channels);
    channel_b = (channel_a + 1 + rng.below(env.num_channels - 1)) % env.num_channels;
    random_code(code_a, 1023);
    random_code(code_b, 1023);
    signals[0] = make_signal(code_a, MOD_BPSK, L5ChipRate, L5Carrier, 1.5e6, 1210.0, 50.0, 9000);
    signals[1] = make_signal(code_b, MOD_BPSK, L5ChipRate, L5Carrier, 1.5e6, -2980.0, 50.0, 12000);

    one_run(0, plain_a, plain_b, plain_starts, unused);
    env.finish();
    env.reset_all();
    env.setup_ring(env.ring_base, env.ring_size_log2);
    one_run(1, changed_a, changed_b, changed_starts, swap);

    if (plain_starts != changed_starts)
      $error(
          "start blocks differ between the runs (%0d %0d, %0d %0d), cannot compare",
          plain_starts[0],
          plain_starts[1],
          changed_starts[0],
          changed_starts[1]
      );

    // B accumulates exactly as without the RECFG
    if (plain_b.size() < 4) $error("channel B made %0d dumps", plain_b.size());
    foreach (changed_b[k]) begin
      if (k >= plain_b.size()) break;
      if (!same_dump(plain_b[k], changed_b[k]))
        $error(
            "channel B dump %0d differs after a RECFG of channel A:\n  without %s\n  with    %s",
            k,
            record_name(
                plain_b[k]
            ),
            record_name(
                changed_b[k]
            )
        );
      compared++;
    end
    if (changed_b.size() != plain_b.size())
      $error(
          "channel B made %0d dumps with the RECFG and %0d without",
          changed_b.size(),
          plain_b.size()
      );

    // A is unchanged up to the swap epoch, which closes its last old interval
    if (swap == '0) begin
      $error("no SWAP record for channel A");
    end else begin
      swap_time = record_time(swap);
      foreach (changed_a[k]) begin
        longint unsigned t = record_time(changed_a[k]);
        if (t > swap_time) begin
          if (record_generation(changed_a[k]) != record_generation(swap))
            $error(
                "A dump after the swap has generation %0d, SWAP %0d",
                record_generation(
                    changed_a[k]
                ),
                record_generation(
                    swap
                )
            );
          if (k > 0 && record_time(
                  changed_a[k-1]
              ) == swap_time && ((record_flags(
                  changed_a[k]
              ) >> FLAG_FIRST_OF_GEN) & 1) == 0)
            $error("first A dump after the swap is not flagged first of generation");
          if (k > 0 && record_time(changed_a[k-1]) >= swap_time) begin
            longint unsigned spacing = t - record_time(changed_a[k-1]);
            if (spacing < 2 * Period - 16 || spacing > 2 * Period + 16)
              $error("A dumps %0d samples apart after the swap to tcoh 2", spacing);
          end
        end else begin
          if (k < plain_a.size() && !same_dump(plain_a[k], changed_a[k]))
            $error("A dump %0d before the swap differs from the run without RECFG", k);
          if (t == swap_time && record_generation(changed_a[k]) + 1 != record_generation(swap))
            $error(
                "the dump at the swap epoch has generation %0d, SWAP %0d",
                record_generation(
                    changed_a[k]
                ),
                record_generation(
                    swap
                )
            );
        end
      end
      begin
        bit found = 0;
        foreach (changed_a[k]) if (record_time(changed_a[k]) == swap_time) found = 1;
        if (!found) $error("no A dump closes at the swap epoch %0d", swap_time);
      end
    end
    $display("compared %0d dumps of channel B, swap of A at sample %0d", compared, swap_time);
  endtask
endclass

// RECFGs swept across the epoch and into the slot of a pending swap
class ppy_tb_test_recfg_epoch extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 4_000_000;
  endfunction

  int ok_count;
  int replaced_count;

  task automatic reconfigure(int channel, int step);
    bit [31:0] args[6];
    bit [511:0] ack;
    int id;
    args = '{default: 0};
    args[0] = 32'(channel);
    args[1] = {3'd0, 5'(4 + step % 3), 3'd0, 5'(1 + step % 3), 16'd0};
    args[5] = common_word5(1, 100 + step, 20, 6);
    env.push(OP_RECFG, args, id);
    if (id < 0) return;
    env.wait_ack(id, ack);
    case (env.ack_status(
        ack
    ))
      ACK_OK: ok_count++;
      ACK_OK_REPLACED: replaced_count++;
      default: $error("RECFG of channel %0d: status %s", channel, status_name(env.ack_status(ack)));
    endcase
  endtask

  task automatic body();
    bit code[];
    ppy_tb_signal signals[$];
    longint unsigned start;
    longint unsigned epochs[$];
    int channels = env.num_channels < 8 ? env.num_channels : 8;
    int swap_count = 0;
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 10230);
    env.load_code(3, code);
    ok_count = 0;
    replaced_count = 0;
    for (int c = 0; c < channels; c++) begin
      longint unsigned epoch = env.fe.core_time + 8000 + 64'(4000 * c) + 64'(rng.below(64));
      ppy_tb_signal signal = make_signal(
          code, MOD_BPSK, L5ChipRate, 0.0, 0.7e6, real'(rng.range(-900, 900)), 52.0, epoch
      );
      signals.push_back(signal);
      epochs.push_back(epoch);
      env.fe.signals.push_back(signal);
    end
    foreach (signals[c]) env.track(c, DescFixed, signals[c], 3, 2, 4, 1, 120, 0, 4, start);

    // Per period and channel: one RECFG half a period early, one swept over the epoch
    for (int period = 1; period <= 4; period++) begin
      fork
        begin
          for (int c = 0; c < channels; c++) begin
            automatic int ch = c;
            automatic int p = period;
            automatic longint unsigned epoch = epochs[ch] + 64'(40920 * p);
            automatic longint unsigned block_end = (epoch / 1024 + 1) * 1024;
            automatic int sweep = ((p * channels + ch) * 23) % 192 - 64 + 14 * ch;
            fork
              begin
                while (env.fe.core_time < epoch - 20000) @(posedge env.fe_vif.clk);
                reconfigure(ch, 2 * p);
                while (env.fe.core_time < block_end + 64'(sweep)) @(posedge env.fe_vif.clk);
                env.core_cycles(rng.below(10));
                reconfigure(ch, 2 * p + 1);
              end
            join_none
          end
          wait fork;
        end
      join
    end

    // Channel 0's epochs lead the others' by less than a period, so its second dump from here
    // comes after the latest swap that the last RECFGs can make
    wait_dumps(0, env.dumps.exists(0) ? env.dumps[0].size() + 2 : 2, 1_500_000);
    for (int c = 0; c < channels; c++) if (env.swaps.exists(c)) swap_count += env.swaps[c].size();
    $display("RECFG: %0d accepted, %0d replaced a pending shadow, %0d swaps", ok_count,
             replaced_count, swap_count);
    if (swap_count != ok_count)
      $error("%0d RECFGs opened a shadow but %0d swaps followed", ok_count, swap_count);
  endtask
endclass

// LATCH of every channel, then of a few
class ppy_tb_test_latch_all extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 3_000_000 + 100_000 * longint'(env.num_channels);
  endfunction

  task automatic check_latches(int first, bit [63:0] mask, longint unsigned pushed);
    int count = 0;
    longint unsigned t = 0;
    for (int k = first; k < env.latches.size(); k++) begin
      bit [511:0] latch = env.latches[k];
      int ch = record_channel(latch);
      if (!mask[ch]) $error("LATCH record for channel %0d outside the mask", ch);
      if (count == 0) t = record_time(latch);
      else if (record_time(latch) != t)
        $error("LATCH of channel %0d at sample %0d, others at %0d", ch, record_time(latch), t);
      count++;
    end
    if (count != $countones(mask))
      $error("%0d LATCH records for %0d latched channels", count, $countones(mask));
    if (!latch_time_ok(t, pushed)) $error("LATCH at sample %0d, command pushed at %0d", t, pushed);
  endtask

  task automatic body();
    bit code[];
    bit [31:0] args[6];
    bit [511:0] ack;
    bit [63:0] mask;
    longint unsigned start;
    longint unsigned pushed;
    int first;
    setup_bands();
    env.set_ctrl(0, 0);
    random_code(code, 10230);
    env.load_code(0, code);
    for (int c = 0; c < env.num_channels; c++) begin
      ppy_tb_signal signal = make_signal(
          code,
          MOD_BPSK,
          L5ChipRate,
          L5Carrier,
          1.5e6,
          real'(rng.range(
              -4000, 4000
          )),
          47.0,
          env.fe.core_time + 64'(rng.below(
              40920))
      );
      env.fe.signals.push_back(signal);
      env.track(c, DescL5, signal, 0, 2, 4, 1, 120, 40, 8, start);
    end

    args = '{default: 0};
    args[0] = 32'hffff_ffff;
    args[1] = 32'h0000_ffff;
    mask = (env.num_channels >= 64) ? '1 : (64'd1 << env.num_channels) - 1;
    env.wait_samples(3000);
    pushed = env.fe.core_time;
    env.command(OP_LATCH, args, ACK_OK, ack, "LATCH all");
    env.wait_samples(4096);
    env.drain(2000);
    check_latches(0, mask, pushed);

    first   = env.latches.size();
    args[0] = 32'h0000_0005;
    args[1] = 0;
    pushed  = env.fe.core_time;
    env.command(OP_LATCH, args, ACK_OK, ack, "LATCH channels 0 and 2");
    env.wait_samples(4096);
    env.drain(2000);
    check_latches(first, 64'h5, pushed);
  endtask
endclass

// Ring full with firmware not reading, FIFO overflow, then draining
class ppy_tb_test_ring_full extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 5_000_000;
  endfunction

  localparam int BurstLatches = 40;
  localparam int SpacedLatches = 20;

  int channels = 0;

  virtual function void after_finish();
    $display("ring full: the model expects %0d LATCH records, %0d were read",
             env.model.latch_records_expected(), env.latches.size());
  endfunction

  // One LATCH record per channel for each block that a burst reaches, never two at one block
  task automatic check_burst(int first, longint unsigned pushed, longint unsigned acked);
    longint unsigned earliest = pushed >= 1024 ? 1024 * (pushed / 1024 - 1) : 0;
    for (int c = 0; c < channels; c++) begin
      longint unsigned times[$];
      for (int k = first; k < env.latches.size(); k++) begin
        longint unsigned t = record_time(env.latches[k]);
        if (record_channel(env.latches[k]) != c) continue;
        if (t % 1024 != 0 || t < earliest || t > acked + 2048)
          $error(
              "channel %0d: LATCH at %0d, burst pushed from %0d and acknowledged by %0d",
              c,
              t,
              pushed,
              acked
          );
        foreach (times[n]) if (times[n] == t) $error("channel %0d: two LATCH records at %0d", c, t);
        times.push_back(t);
      end
      if (times.size() == 0)
        $error("channel %0d: no LATCH record for a burst of %0d", c, BurstLatches);
      $display("ring full: channel %0d wrote %0d LATCH records for the burst", c, times.size());
    end
  endtask

  task automatic body();
    bit code[];
    bit [31:0] args[6];
    bit [31:0] data;
    bit [31:0] drops;
    longint unsigned start;
    int id;
    int rejected_pushes = 0;
    channels = env.num_channels < 4 ? env.num_channels : 4;
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 10230);
    env.load_code(0, code);

    // The smallest ring, so 16 records fill it
    env.write_reg(RegRingCtrl, 0);
    env.setup_ring(env.ring_base, 4);
    env.write_reg(RegRingWatermark, 8);
    env.write_reg(RegIrqMask, 32'h7f);
    for (int c = 0; c < channels; c++) begin
      ppy_tb_signal signal = make_signal(
          code,
          MOD_BPSK,
          L5ChipRate,
          L5Carrier,
          1.5e6,
          real'(rng.range(
              -4000, 4000
          )),
          48.0,
          env.fe.core_time + 64'(rng.below(
              40920))
      );
      env.fe.signals.push_back(signal);
      env.track(c, DescL5, signal, 0, 2, 4, 1, 120, 40, 8, start);
    end
    for (int c = 0; c < channels; c++) wait_dumps(c, 1, 2_000_000);
    env.drain(1000);

    // A burst that firmware reads in full
    args = '{default: 0};
    args[0] = 32'hffff_ffff;
    begin
      int ids[$];
      int first = env.latches.size();
      longint unsigned pushed = env.fe.core_time;
      longint unsigned acked = 0;
      bit [511:0] ack;
      env.axil.max_delay = 0;
      for (int k = 0; k < BurstLatches; k++) begin
        env.push(OP_LATCH, args, id, 1);
        if (id < 0) rejected_pushes++;
        else ids.push_back(id);
      end
      env.axil.max_delay = 3;
      foreach (ids[k]) begin
        env.wait_ack(ids[k], ack);
        if (ack != '0 && record_time(ack) > acked) acked = record_time(ack);
      end
      env.wait_samples(3 * 1024);
      env.drain(1000);
      check_burst(first, pushed, acked);
    end

    // Firmware stops reading. The same burst again, then LATCHes a block and a half apart, each
    // of which adds an ACK and one record per channel, so the FIFO overflows.
    env.reader_paused  = 1;
    env.axil.max_delay = 0;
    for (int k = 0; k < BurstLatches; k++) begin
      env.push(OP_LATCH, args, id, 1);
      if (id < 0) rejected_pushes++;
    end
    env.axil.max_delay = 3;
    for (int k = 0; k < SpacedLatches; k++) begin
      env.wait_samples(1536);
      env.push(OP_LATCH, args, id, 1);
      if (id < 0) rejected_pushes++;
    end
    // The LATCHes above give far more records than the ring and the FIFO hold, so four blocks
    // for the last one's records are enough
    env.wait_samples(4 * 1024);
    env.read_reg(RegDropCount, drops);
    if (drops == 0) $error("no record dropped with the ring full and the FIFO filled");
    env.expect_reg(RegIrqStatus, 32'(1 << IrqRecordDrop), 32'(1 << IrqRecordDrop));
    env.expect_reg(RegIrqStatus, 32'h1, 32'h1);
    if (env.core_vif.irq !== 1) $error("irq low with RECORD_DROP raised and enabled");
    if (rejected_pushes > 0)
      env.expect_reg(RegStatus, 32'(1 << StatusQueueOverflow), 32'(1 << StatusQueueOverflow));
    $display("ring full: %0d records dropped, %0d pushes refused with a full queue", drops,
             rejected_pushes);

    // Firmware reads again; one more record brings out the OVERFLOW record
    env.reader_paused = 0;
    env.drain(2000);
    env.write_reg(RegIrqStatus, 32'h7f);
    args[0] = 0;
    env.push(OP_LATCH, args, id);
    env.drain(2000);
    env.read_reg(RegDropCount, data);
    if (env.overflow_total != 64'(data))
      $error("OVERFLOW records count %0d drops, DROP_COUNT reads %0d", env.overflow_total, data);
  endtask
endclass

// Core reset in the middle of a record burst and of a command push
class ppy_tb_test_core_reset extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 5_000_000;
  endfunction

  bit code[];
  ppy_tb_signal signal;

  task automatic start_channel(int channel);
    longint unsigned start;
    setup_bands();
    env.set_ctrl(0, 1);
    env.load_code(0, code);
    env.fe.signals.delete();
    signal.chips_at_zero = 0.0;
    signal.chips_at_zero = -signal.code_chips(env.fe.time_of(env.fe.core_time + 6000));
    env.fe.signals.push_back(signal);
    env.track(channel, DescL5, signal, 0, 2, 4, 1, 120, 40, 8, start);
  endtask

  task automatic reset_now(string where);
    core_reset_pulse(where);
    env.setup_ring(env.ring_base, env.ring_size_log2);
  endtask

  task automatic core_reset_pulse(string where);
    $display("core reset %s at %0d samples", where, env.fe.core_time);
    env.assert_core_reset();
    env.core_cycles(30 + rng.below(40));
    env.release_core_reset(1);
  endtask

  task automatic body();
    bit [31:0] args[6];
    bit [511:0] ack;
    bit [31:0] data;
    bit [1:0] resp;
    bit done;
    int channel = rng.below(env.num_channels);
    random_code(code, 10230);
    signal = make_signal(code, MOD_BPSK, L5ChipRate, L5Carrier, 1.5e6, 640.0, 50.0, 6000);
    start_channel(channel);
    wait_dumps(channel, 1, 1_500_000);

    // Mid-burst: after the fourth beat of a record burst
    do
      @(posedge env.axi_vif.clk);
    while (!(env.axi_vif.wvalid && env.axi_vif.wready && env.memory.w_beat_count() == 3));
    reset_now("after beat 4 of a burst");
    env.expect_reg(RegCmdStatus, 0, 32'h1f);
    start_channel(channel);
    wait_dumps(channel, 2, 1_500_000);
    env.check_lock(channel, 2, "after the mid-burst reset");

    // Mid-command: CMD_PUSH address taken, reset before the response
    args = '{default: 0};
    args[0] = 32'hffff_ffff;
    foreach (args[a]) env.write_reg(RegCmdArg0 + 16'(4 * a), args[a]);
    fork
      env.axil.write(RegCmdPush, 32'(OP_LATCH), resp, done);
      begin
        do @(posedge env.core_vif.clk); while (!(env.axil_vif.awvalid && env.axil_vif.awready));
        core_reset_pulse("one cycle after a CMD_PUSH address");
      end
    join
    if (done) $display("the CMD_PUSH completed before the reset took it (response %0d)", resp);
    env.setup_ring(env.ring_base, env.ring_size_log2);

    // IDs start again at 0 and the block works as after power-up
    env.expect_reg(RegCmdStatus, 0, 32'hffff_001f);
    start_channel(channel);
    wait_dumps(channel, 2, 1_500_000);
    env.check_lock(channel, 2, "after the mid-command reset");
    if (!env.acks.exists(0)) $error("no ACK for command 0 after the reset");
  endtask
endclass

// Front-end reset in the middle of a block while channels track. Only the flags of the dumps
// around the reset are checked, so 1,023-chip codes (0.1 ms) keep the run short.
class ppy_tb_test_fe_reset extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 4_000_000;
  endfunction

  task automatic body();
    bit code[];
    longint unsigned start;
    longint unsigned gap_block;
    int dumps_before[2];
    int channels[2];
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 1023);
    env.load_code(0, code);
    channels[0] = rng.below(env.num_channels);
    channels[1] = (channels[0] + 1) % env.num_channels;
    foreach (channels[k]) begin
      ppy_tb_signal signal = make_signal(
          code,
          MOD_BPSK,
          L5ChipRate,
          L5Carrier,
          1.5e6,
          real'(rng.range(
              -3000, 3000
          )),
          50.0,
          env.fe.core_time + 5000 + 64'(17000 * k)
      );
      env.fe.signals.push_back(signal);
      env.track(channels[k], DescL5, signal, 0, 2, 4, 1, 120, 40, 8, start);
    end
    foreach (channels[k]) wait_dumps(channels[k], 2, 1_500_000);

    env.wait_block_offset(300, 700);
    gap_block = env.fe.core_time / 1024;
    foreach (channels[k]) dumps_before[k] = env.dumps[channels[k]].size();
    $display("front-end reset at sample %0d, block %0d is reused", env.fe.core_time, gap_block);
    env.pulse_fe_reset(5 + rng.below(20));
    foreach (channels[k]) wait_dumps(channels[k], dumps_before[k] + 2, 1_500_000);

    // The first dump closing in or after the reused block carries GAP
    foreach (channels[k]) begin
      int ch = channels[k];
      bit seen = 0;
      foreach (env.dumps[ch][n]) begin
        bit [511:0] d = env.dumps[ch][n];
        if (record_time(d) / 1024 >= gap_block && !seen) begin
          seen = 1;
          if (((record_flags(d) >> FLAG_GAP) & 1) == 0)
            $error(
                "channel %0d: first dump after the front-end reset has no GAP flag: %s",
                ch,
                record_name(
                    d
                )
            );
        end else if (seen && ((record_flags(d) >> FLAG_GAP) & 1) == 1) begin
          $error("channel %0d: a later dump also carries GAP: %s", ch, record_name(d));
        end
      end
      if (!seen) $error("channel %0d: no dump after the front-end reset", ch);
    end
  endtask
endclass

// Error response on one record burst: the writer stops and resumes at RING_DONE. The channel
// only supplies records, so a 1,023-chip code (0.1 ms) keeps the run short.
class ppy_tb_test_ring_error extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 3_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit [31:0] data;
    bit [31:0] done_count;
    longint unsigned start;
    longint unsigned limit;
    int channel = rng.below(env.num_channels);
    ppy_tb_signal signal;
    setup_bands();
    env.set_ctrl(0, 1);
    env.write_reg(RegIrqMask, 32'h7f);
    random_code(code, 1023);
    env.load_code(0, code);
    signal = make_signal(code, MOD_BPSK, L5ChipRate, L5Carrier, 1.5e6, 300.0, 50.0,
                         env.fe.core_time + 6000);
    env.fe.signals.push_back(signal);
    env.track(channel, DescL5, signal, 0, 2, 4, 1, 120, 40, 8, start);
    wait_dumps(channel, 1, 1_500_000);

    env.write_error_expected = 1;
    env.memory.error_burst = longint'(env.memory.burst_count) + 2;
    limit = env.cycle + 1_000_000;
    do begin
      env.core_cycles(500);
      env.read_reg(RegStatus, data);
    end while (!data[StatusWriteError] && env.cycle < limit);
    if (!data[StatusWriteError]) $error("STATUS.WRITE_ERROR never set after an error response");
    env.expect_reg(RegRingCtrl, 0, 32'h1);
    env.expect_reg(RegIrqStatus, 32'(1 << IrqWriteError), 32'(1 << IrqWriteError));
    if (env.core_vif.irq !== 1) $error("irq low with WRITE_ERROR raised and enabled");
    env.drain(2000);
    env.read_reg(RegRingDone, done_count);
    if (64'(done_count) != env.memory.acked_index)
      $error(
          "RING_DONE %0d after the error, %0d records acknowledged in order",
          done_count,
          env.memory.acked_index
      );

    // Firmware clears the error and enables the writer again
    env.write_reg(RegStatus, 32'(1 << StatusWriteError));
    env.write_reg(RegIrqStatus, 32'(1 << IrqWriteError));
    env.memory.restart(64'(done_count));
    env.write_reg(RegRingCtrl, 1);
    wait_dumps(channel, env.dumps[channel].size() + 2, 1_500_000);
    env.expect_reg(RegStatus, 0, 32'(1 << StatusWriteError));
    if (env.overflow_total == 0) $error("no OVERFLOW record after the records lost to the error");
  endtask
endclass

// Ring full with firmware not reading, then draining, with DUMP and UPDATE records of 8 channels
class ppy_tb_test_ring_drain extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 3_000_000;
  endfunction

  longint unsigned drops_read;

  task automatic body();
    bit code[];
    bit [31:0] drops;
    bit [31:0] done_count;
    longint unsigned start;
    int channels = env.num_channels < 8 ? env.num_channels : 8;
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 1023);
    env.load_code(9, code);

    // The smallest ring, 16 records
    env.write_reg(RegRingCtrl, 0);
    env.setup_ring(env.ring_base, 4);
    env.write_reg(RegIrqMask, 32'h7f);
    for (int c = 0; c < channels; c++) begin
      ppy_tb_signal signal = short_signal(
          code, env.fe.core_time + 3000 + 64'(500 * c), real'(rng.range(-900, 900))
      );
      env.fe.signals.push_back(signal);
      env.track(c, DescFixed, signal, 9, 2, 4, 1, 120, 0, 8, start);
    end
    for (int c = 0; c < channels; c++) wait_dumps(c, 2, 1_000_000);
    env.drain(1000);

    // Firmware stops reading with every ACK read; 16 records a period keep coming
    env.reader_paused = 1;
    env.wait_samples(60 * 1024);
    env.read_reg(RegRingDone, done_count);
    if (done_count - env.consumed != 16)
      $error(
          "RING_DONE is %0d records ahead of RING_READ with the ring full, 16 expected",
          done_count - env.consumed
      );
    env.read_reg(RegDropCount, drops);
    if (drops == 0) $error("no record dropped with the ring and the record FIFO full");
    env.expect_reg(RegIrqStatus, 32'(1 << IrqRecordDrop), 32'(1 << IrqRecordDrop));
    if (env.core_vif.irq !== 1) $error("irq low with RECORD_DROP raised and enabled");

    // Firmware drains the ring; the one OVERFLOW record must count every drop
    env.reader_paused = 0;
    env.wait_samples(8 * 1024);
    env.read_reg(RegDropCount, drops);
    drops_read = drops;
    if (!env.type_count.exists(REC_OVERFLOW) || env.type_count[REC_OVERFLOW] != 1)
      $error(
          "%0d OVERFLOW records after one drop episode, 1 expected",
          env.type_count.exists(
              REC_OVERFLOW
          ) ? env.type_count[REC_OVERFLOW] : 0
      );
    if (env.overflow_total != 64'(drops))
      $error("OVERFLOW records count %0d drops, DROP_COUNT reads %0d", env.overflow_total, drops);
    $display("ring drain: %0d records dropped while the ring was full", drops);
  endtask

  // Every drop is a DUMP or UPDATE that the model expected and never read
  virtual function void after_finish();
    if (env.model.records_missing() != env.model.records_reported_dropped() ||
        longint'(env.model.records_missing()) != longint'(drops_read))
      $error(
          "the model missed %0d records, OVERFLOW records report %0d, DROP_COUNT read %0d",
          env.model.records_missing(),
          env.model.records_reported_dropped(),
          drops_read
      );
  endfunction
endclass

// One RECFG a period on each channel, pushed on a sweep across the slot that processes the block
// of the epoch. The ACK time decides which epoch the swap may take.
class ppy_tb_test_recfg_epoch_clock extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 3_500_000;
  endfunction

  localparam int Period = 4092;
  localparam int Steps = 12;

  int same_block[int];
  int later_block[int];

  task automatic sweep(int channel);
    bit [ 31:0] args[6];
    bit [511:0] ack;
    for (int step = 0; step < Steps; step++) begin
      longint unsigned epoch = last_dump_time(channel);
      longint unsigned epoch_block;
      longint unsigned push_time;
      longint unsigned ack_time;
      longint unsigned swap_time;
      longint unsigned limit;
      int swaps_before = env.swaps.exists(channel) ? env.swaps[channel].size() : 0;
      int offset = 14 * channel - 20 + 8 * step;

      // The first epoch whose push time still lies ahead
      do begin
        epoch += Period;
        epoch_block = epoch / 1024;
        push_time   = 64'(longint'(1024 * (epoch_block + 1)) + longint'(offset));
      end while (push_time < env.fe.core_time + 20);
      while (env.fe.core_time < push_time) @(posedge env.fe_vif.clk);

      args = '{default: 0};
      args[0] = 32'(channel);
      args[1] = {3'd0, 5'd4, 3'd0, 5'd2, 16'd0};
      args[5] = common_word5(2, step % 2 == 0 ? 100 : 120, 0, 8);
      env.command(OP_RECFG, args, ACK_OK, ack, $sformatf("RECFG channel %0d step %0d", channel, step
                  ));
      if (ack == '0) return;
      ack_time = record_time(ack);
      limit = env.cycle + 400_000;
      while ((!env.swaps.exists(
          channel
      ) || env.swaps[channel].size() == swaps_before) && env.cycle < limit)
      @(posedge env.core_vif.clk);
      if (!env.swaps.exists(channel) || env.swaps[channel].size() == swaps_before) begin
        $error("channel %0d: no SWAP after the RECFG of step %0d", channel, step);
        return;
      end
      swap_time = record_time(env.swaps[channel][$]);

      // The DLL can move the epochs by a sample, so the grid is matched within two
      if (swap_time + 2 >= epoch && swap_time <= epoch + 2) begin
        same_block[channel]++;
        epoch = swap_time;
      end else if (swap_time + 2 >= epoch + Period && swap_time <= epoch + Period + 2) begin
        later_block[channel]++;
      end else begin
        $error("channel %0d: swap at %0d, epochs at %0d and %0d", channel, swap_time, epoch,
               epoch + Period);
      end
      if (ack_time < 1024 * (epoch_block + 1) && swap_time != epoch) $error(
          "channel %0d: RECFG acknowledged at %0d before block %0d was complete, swap at %0d \
instead of the epoch at %0d", channel, ack_time, epoch_block, swap_time, epoch);
      if (ack_time >= 1024 * (epoch_block + 2) && swap_time == epoch) $error(
          "channel %0d: RECFG acknowledged at %0d after block %0d was processed, swap at its \
epoch %0d", channel, ack_time, epoch_block, epoch);
    end
  endtask

  task automatic body();
    bit code[];
    longint unsigned start;
    longint unsigned base_block;
    int channels = env.num_channels < 8 ? env.num_channels : 8;
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 1023);
    env.load_code(9, code);

    // Epochs in the middle of a block, two channels a block
    base_block = env.fe.core_time / 1024 + 8;
    for (int c = 0; c < channels; c++) begin
      longint unsigned epoch = 1024 * (base_block + 64'(c % 4)) + 400 + 64'(40 * (c / 4));
      ppy_tb_signal signal = short_signal(code, epoch, real'(rng.range(-900, 900)));
      env.fe.signals.push_back(signal);
      env.track(c, DescFixed, signal, 9, 2, 4, 2, 120, 0, 8, start);
      same_block[c]  = 0;
      later_block[c] = 0;
    end
    for (int c = 0; c < channels; c++) wait_dumps(c, 1, 1_000_000);

    // The outer fork keeps wait fork away from the environment's own processes
    fork
      begin
        for (int c = 0; c < channels; c++) begin
          fork
            automatic int channel = c;
            sweep(channel);
          join_none
        end
        wait fork;
      end
    join

    // The sweep must cross the point where the block's processing starts for each channel
    for (int c = 0; c < channels; c++) begin
      $display("channel %0d: %0d swaps at the epoch of the RECFG's block, %0d one period later", c,
               same_block[c], later_block[c]);
      if (same_block[c] == 0 || later_block[c] == 0)
        $error("channel %0d: the sweep did not reach both sides of the slot", c);
    end
  endtask
endclass

// TRK re-tasks a channel right after a dump, while the loop update of that dump is in flight
class ppy_tb_test_retask_in_flight extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 3_000_000;
  endfunction

  task automatic body();
    bit code_a[];
    bit code_b[];
    ppy_tb_signal signals[2];
    longint unsigned start;
    int hits = 0;
    int channel = rng.below(env.num_channels);
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code_a, 1023);
    random_code(code_b, 1023);
    env.load_code(9, code_a);
    env.load_code(11, code_b);

    // Two satellites far apart in Doppler, so a stale update shows in the carrier word
    signals[0] = short_signal(code_a, env.fe.core_time + 3000, -700.0);
    signals[1] = short_signal(code_b, env.fe.core_time + 5000, 800.0);
    env.fe.signals.push_back(signals[0]);
    env.fe.signals.push_back(signals[1]);
    env.track(channel, DescFixed, signals[0], 9, 2, 4, 1, 120, 40, 8, start);
    wait_dumps(channel, 2, 1_000_000);

    // Each TRK goes in while the block of the next epoch is received, so the old task still
    // dumps at that epoch and the manager may start the new task in the next block
    for (int k = 0; k < 6; k++) begin
      longint unsigned epoch = last_dump_time(channel);
      longint unsigned epoch_block;
      longint unsigned push_time;
      int old_generation = record_generation(env.dumps[channel][$]);
      int dumps_before;
      bit old_dump = 0;
      int next = (k + 1) % 2;
      do begin
        epoch += 4092;
        epoch_block = epoch / 1024;
        push_time   = 1024 * epoch_block + 64'(100 + 140 * k);
      end while (push_time < env.fe.core_time + 20);
      while (env.fe.core_time < push_time) @(posedge env.fe_vif.clk);
      dumps_before = env.dumps[channel].size();
      env.track(channel, DescFixed, signals[next], next == 0 ? 9 : 11, 2, 4, 1, 120, 40, 8, start);
      wait_dumps(channel, dumps_before + 3, 1_000_000);
      foreach (env.dumps[channel][n])
      if (record_generation(
              env.dumps[channel][n]
          ) == old_generation && record_time(
              env.dumps[channel][n]
          ) + 2 >= epoch && record_time(
              env.dumps[channel][n]
          ) <= epoch + 2)
        old_dump = 1;
      if (old_dump && start == epoch_block + 1) hits++;
      $display(
          "re-task %0d pushed at %0d: old task dumps at %0d (%0s), new task starts at block %0d",
          k, push_time, epoch, old_dump ? "seen" : "not seen", start);
    end
    if (hits == 0) $error("no re-task started in the block after a dump of the old task");
  endtask
endclass

// Front-end reset in the middle of a block with every channel tracking
class ppy_tb_test_fe_reset_all extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 3_000_000;
  endfunction

  task automatic body();
    bit code[];
    longint unsigned start;
    longint unsigned gap_block;
    int dumps_before[int];
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 1023);
    env.load_code(9, code);
    for (int c = 0; c < env.num_channels; c++) begin
      ppy_tb_signal signal = short_signal(
          code, env.fe.core_time + 3000 + 64'(rng.below(4092)), real'(rng.range(-900, 900))
      );
      env.fe.signals.push_back(signal);
      env.track(c, DescFixed, signal, 9, 2, 4, 1, 120, 0, 8, start);
    end
    for (int c = 0; c < env.num_channels; c++) wait_dumps(c, 2, 1_000_000);

    for (int pulse = 0; pulse < 2; pulse++) begin
      env.wait_block_offset(200 + 300 * pulse, 400 + 300 * pulse);
      gap_block = env.fe.core_time / 1024;
      for (int c = 0; c < env.num_channels; c++) dumps_before[c] = env.dumps[c].size();
      $display("front-end reset at sample %0d, block %0d is reused", env.fe.core_time, gap_block);
      env.pulse_fe_reset(3 + rng.below(20));
      for (int c = 0; c < env.num_channels; c++) wait_dumps(c, dumps_before[c] + 2, 1_000_000);

      // Exactly the first dump closing in or after the reused block carries GAP
      for (int c = 0; c < env.num_channels; c++) begin
        bit seen = 0;
        for (int n = dumps_before[c] - 1; n < env.dumps[c].size(); n++) begin
          bit [511:0] d = env.dumps[c][n];
          bit gap = ((record_flags(d) >> FLAG_GAP) & 1) == 1;
          if (record_time(d) / 1024 < gap_block) begin
            if (gap) $error("channel %0d: GAP before the front-end reset: %s", c, record_name(d));
          end else if (!seen) begin
            seen = 1;
            if (!gap)
              $error("channel %0d: first dump after the reset has no GAP: %s", c, record_name(d));
          end else if (gap) begin
            $error("channel %0d: a later dump also carries GAP: %s", c, record_name(d));
          end
        end
        if (!seen) $error("channel %0d: no dump after the front-end reset", c);
      end
    end
  endtask
endclass

// Every channel reconfigured with its swap in one block, against the correlator's block budget
class ppy_tb_test_load_recfg extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 3_000_000 + 100_000 * longint'(env.num_channels);
  endfunction

  localparam int Period = 4092;
  localparam int NewTcoh = 2;

  task automatic body();
    bit codes[8][];
    bit [31:0] args[6];
    bit [31:0] data;
    bit [511:0] ack;
    longint unsigned start;
    longint unsigned anchor_block;
    longint unsigned swap_block;
    longint unsigned periods = 0;
    longint unsigned planned[int];
    int offsets[int];
    int ids[$];
    int in_block = 0;
    setup_bands();
    env.set_ctrl(0, 1);
    for (int k = 0; k < 8; k++) begin
      random_code(codes[k], 1023);
      env.load_code(9 + k, codes[k]);
    end

    // Epochs of all channels share a block: a period is 4 blocks less 4 samples, so every
    // channel's epoch moves 4 samples earlier each period and they stay together
    anchor_block = env.fe.core_time / 1024 + 8;
    for (int c = 0; c < env.num_channels; c++) begin
      ppy_tb_signal signal;
      offsets[c] = 320 + 8 * (c % 48);
      signal = centred_signal(codes[c%8], 1024 * anchor_block + 64'(offsets[c]),
                              real'(rng.range(-900, 900)));
      env.fe.signals.push_back(signal);
      env.track(c, DescFixed, signal, 9 + c % 8, 1 + c % 3, (c % 4 == 3) ? 31 : 4, 1, 120, 0, 8,
                start);
    end
    for (int c = 0; c < env.num_channels; c++) wait_dumps(c, 2, 1_000_000);

    // Target block: its predecessor epoch block must be fully processed before the first push
    do begin
      periods++;
      swap_block = anchor_block + 4 * periods;
    end while (1024 * (swap_block - 3) + 800 < env.fe.core_time + 100);
    for (int c = 0; c < env.num_channels; c++)
      planned[c] = 1024 * swap_block + 64'(offsets[c]) - 4 * periods;
    while (env.fe.core_time < 1024 * (swap_block - 3) + 800) @(posedge env.fe_vif.clk);

    // At most eight commands in the queue, so no push is refused
    env.axil.max_delay = 0;
    for (int c = 0; c < env.num_channels; c++) begin
      int id;
      args = '{default: 0};
      args[0] = 32'(c);
      args[1] = {3'd0, 5'd6, 3'd0, 5'd3, 16'd0};
      args[5] = common_word5(NewTcoh, 100, 0, 6);
      if (ids.size() >= 8) env.wait_ack(ids[ids.size()-8], ack);
      env.push(OP_RECFG, args, id);
      if (id >= 0) ids.push_back(id);
    end
    env.axil.max_delay = 3;
    foreach (ids[k]) begin
      env.wait_ack(ids[k], ack);
      if (ack == '0) continue;
      if (env.ack_status(ack) != ACK_OK)
        $error("RECFG of channel %0d: status %s", k, status_name(env.ack_status(ack)));
      if (record_time(ack) >= 1024 * (swap_block + 1))
        $error(
            "RECFG of channel %0d acknowledged at %0d, after block %0d was complete",
            k,
            record_time(
                ack
            ),
            swap_block
        );
    end

    // Figure of the block that holds every swap, read once its last slot has ended
    while (env.fe.core_time < 1024 * (swap_block + 1) + 950) @(posedge env.fe_vif.clk);
    env.read_reg(RegBlockClocks, data);
    $display("load: block %0d with %0d swaps took %0d core clocks", swap_block, env.num_channels,
             data[13:0]);

    while (env.fe.core_time < 1024 * (swap_block + 1) + 64'(4 * NewTcoh * Period))
      @(posedge env.fe_vif.clk);
    env.drain(2000);

    for (int c = 0; c < env.num_channels; c++) begin
      longint unsigned swap_time;
      longint unsigned previous;
      int after = 0;
      if (!env.swaps.exists(c) || env.swaps[c].size() != 1) begin
        $error("channel %0d: %0d SWAP records, 1 expected", c, env.swaps.exists(c
               ) ? env.swaps[c].size() : 0);
        continue;
      end
      swap_time = record_time(env.swaps[c][0]);
      if (swap_time / 1024 == swap_block) in_block++;
      if (swap_time + 2 < planned[c] || swap_time > planned[c] + 2)
        $error(
            "channel %0d: swap at %0d, its epoch in block %0d is at %0d",
            c,
            swap_time,
            swap_block,
            planned[c]
        );

      // Dumps go on at the new interval with no gap
      previous = swap_time;
      foreach (env.dumps[c][n]) begin
        bit [511:0] d = env.dumps[c][n];
        longint unsigned t = record_time(d);
        if (t <= swap_time) continue;
        if (t - previous + 2 < NewTcoh * Period || t - previous > NewTcoh * Period + 2)
          $error(
              "channel %0d: dump at %0d follows the one at %0d, %0d samples expected",
              c,
              t,
              previous,
              NewTcoh * Period
          );
        if (after == 0 && ((record_flags(d) >> FLAG_FIRST_OF_GEN) & 1) == 0)
          $error("channel %0d: first dump after the swap is not first of generation", c);
        previous = t;
        after++;
      end
      if (after < 3) $error("channel %0d: %0d dumps after the swap, at least 3 expected", c, after);
    end
    $display("load: %0d of %0d swaps in block %0d", in_block, env.num_channels, swap_block);
    if (in_block != env.num_channels)
      $error("%0d swaps fell outside block %0d", env.num_channels - in_block, swap_block);
    report_block_clocks();
  endtask

  task automatic report_block_clocks();
    bit [31:0] data;
    env.read_reg(RegBlockClocks, data);
    $display("load: max block clocks %0d of 10,240 (budget 7,000)", data[29:16]);
    if (data[29:16] == 0 || data[29:16] > BLOCK_BUDGET_CLOCKS)
      $error(
          "largest block takes %0d core clocks, the budget is %0d", data[29:16], BLOCK_BUDGET_CLOCKS
      );
  endtask
endclass

// Slow write responses with the slot committed only at its B: RING_DONE must not run ahead
class ppy_tb_test_ring_done_order extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 3_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit [31:0] args[6];
    bit [511:0] ack;
    longint unsigned start;
    int channels = env.num_channels < 8 ? env.num_channels : 8;
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 1023);
    env.load_code(9, code);

    // Sixteen slots, so every slot is reused every few blocks
    env.write_reg(RegRingCtrl, 0);
    env.setup_ring(env.ring_base, 4);
    env.memory.commit_at_b = 1;
    env.memory.max_b_latency = 300;
    env.poll_min = 4;
    env.poll_span = 40;
    for (int c = 0; c < channels; c++) begin
      ppy_tb_signal signal = centred_signal(
          code, env.fe.core_time + 3000 + 64'(rng.below(4092)), real'(rng.range(-900, 900))
      );
      env.fe.signals.push_back(signal);
      env.track(c, DescFixed, signal, 9, 2, 4, 1, 120, 0, 8, start);
    end

    // A LATCH of every channel now and then adds a burst of records
    for (int k = 0; k < 6; k++) begin
      env.wait_samples(8 * 1024 + 64'(rng.below(1024)));
      args = '{default: 0};
      args[0] = 32'hffff_ffff;
      env.command(OP_LATCH, args, ACK_OK, ack, "LATCH all");
    end
    env.wait_samples(4 * 1024);

    $display("ring done order: %0d records read, %0d bursts, up to %0d outstanding", env.consumed,
             env.memory.burst_count, env.memory.max_outstanding);
    $display("ring done order: %0d of %0d RING_DONE reads found a burst's data not yet committed",
             env.done_reads_in_flight, env.done_reads);
    if (env.memory.max_outstanding < 4)
      $error("at most %0d bursts were outstanding, the test needs 4", env.memory.max_outstanding);
    if (env.done_reads_in_flight == 0)
      $error("no RING_DONE read came while a burst's data was in flight");
    if (env.consumed < 10 * 16)
      $error("only %0d records read, 10 laps of the ring expected", env.consumed);
    for (int c = 0; c < channels; c++) wait_dumps(c, ShortCodeLockDumps, 1_000_000);
    for (int c = 0; c < channels; c++) env.check_lock(c, ShortCodeLockDumps, "ring done order");
  endtask
endclass

// A swap on each position of the eight-sample group, and on the first sample of a block
class ppy_tb_test_swap_wrap_group extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 3_000_000;
  endfunction

  localparam int Period = 4092;
  localparam int LongTcoh = 3;

  task automatic reconfigure(int channel, longint unsigned epoch, int tcoh, int d1, int d2,
                             int pll_bw);
    bit [ 31:0] args[6];
    bit [511:0] ack;
    while (env.fe.core_time < epoch - 2000) @(posedge env.fe_vif.clk);
    args = '{default: 0};
    args[0] = 32'(channel);
    args[1] = {3'd0, 5'(d2), 3'd0, 5'(d1), 16'd0};
    args[5] = common_word5(tcoh, pll_bw, 0, 4);
    env.command(OP_RECFG, args, ACK_OK, ack, $sformatf(
                "RECFG channel %0d for epoch %0d", channel, epoch));
    if (ack != '0 && record_time(ack) >= 1024 * (epoch / 1024 + 1))
      $error(
          "channel %0d: RECFG acknowledged at %0d, after the block of epoch %0d",
          channel,
          record_time(
              ack
          ),
          epoch
      );
  endtask

  task automatic body();
    bit code[];
    longint unsigned start;
    longint unsigned swap_block;
    longint unsigned planned[8];
    bit covered[8];
    bit block_start_covered = 0;
    int channels = env.num_channels < 8 ? env.num_channels : 8;
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 1023);
    env.load_code(9, code);

    // Channel c has its epoch at group position c; channel 0 on the block's first sample
    swap_block = env.fe.core_time / 1024 + 30;
    for (int c = 0; c < channels; c++) begin
      ppy_tb_signal signal;
      planned[c] = 1024 * swap_block + 64'(129 * c);
      signal = centred_signal(code, planned[c], real'(rng.range(-900, 900)));
      env.fe.signals.push_back(signal);
      env.track(c, DescFixed, signal, 9, 2, 4, 1, 120, 0, 4, start);
    end

    // First swap at an epoch that closes an interval, the second two periods into a
    // three-period interval, which truncates it
    fork
      begin
        for (int c = 0; c < channels; c++) begin
          fork
            automatic int channel = c;
            begin
              reconfigure(channel, planned[channel], LongTcoh, 3, 6, 100);
              reconfigure(channel, planned[channel] + 2 * Period, 1, 1, 5, 120);
            end
          join_none
        end
        wait fork;
      end
    join
    while (env.fe.core_time < planned[channels-1] + 5 * Period) @(posedge env.fe_vif.clk);
    env.drain(2000);

    for (int c = 0; c < channels; c++) begin
      longint unsigned times[2];
      if (!env.swaps.exists(c) || env.swaps[c].size() != 2) begin
        $error("channel %0d: %0d SWAP records, 2 expected", c, env.swaps.exists(c
               ) ? env.swaps[c].size() : 0);
        continue;
      end
      foreach (times[k]) times[k] = record_time(env.swaps[c][k]);
      if (times[0] != planned[c] || times[1] != planned[c] + 2 * Period) begin
        $error("channel %0d: swaps at %0d and %0d, epochs planned at %0d and %0d", c, times[0],
               times[1], planned[c], planned[c] + 2 * Period);
        continue;
      end
      foreach (times[k]) begin
        covered[3'(times[k]%8)] = 1;
        if (times[k] % 1024 == 0) block_start_covered = 1;
      end
      $display("channel %0d: swaps at group position %0d, block offsets %0d and %0d", c,
               times[0] % 8, times[0] % 1024, times[1] % 1024);
      check_swap_dumps(c, times[0], 0, 2 * Period);
      check_swap_dumps(c, times[1], 1, Period);
    end
    for (int p = 1; p < 8; p++) if (!covered[p]) $error("no swap at group position %0d", p);
    if (!block_start_covered) $error("no swap on the first sample of a block");
  endtask

  // The dump closing at the swap ends the old generation; the next one opens the new
  function void check_swap_dumps(int channel, longint unsigned swap_time, bit truncated,
                                 int unsigned next_spacing);
    int at = -1;
    foreach (env.dumps[channel][n]) if (record_time(env.dumps[channel][n]) == swap_time) at = n;
    if (at < 0 || at + 1 >= env.dumps[channel].size()) begin
      $error("channel %0d: no dump at the swap epoch %0d or none after it", channel, swap_time);
      return;
    end
    begin
      bit [511:0] closing = env.dumps[channel][at];
      bit [511:0] next = env.dumps[channel][at+1];
      int flags = record_flags(closing);
      if (((flags >> FLAG_TRUNCATED) & 1) != truncated)
        $error(
            "channel %0d: dump at the swap %0d has TRUNCATED %0d, expected %0d",
            channel,
            swap_time,
            (flags >> FLAG_TRUNCATED) & 1,
            truncated
        );
      if (record_time(next) != swap_time + next_spacing)
        $error(
            "channel %0d: dump after the swap at %0d closes at %0d, expected %0d",
            channel,
            swap_time,
            record_time(
                next
            ),
            swap_time + next_spacing
        );
      if (((record_flags(next) >> FLAG_FIRST_OF_GEN) & 1) == 0)
        $error(
            "channel %0d: dump after the swap at %0d is not first of generation", channel, swap_time
        );
      if (record_generation(next) != record_generation(closing) + 1)
        $error(
            "channel %0d: generations %0d then %0d across the swap at %0d",
            channel,
            record_generation(
                closing
            ),
            record_generation(
                next
            ),
            swap_time
        );
    end
  endfunction
endclass

// L1C pilots with a 20 ms interval; LATCHes inside both 10 ms periods of it
class ppy_tb_test_l1c_latch_straddle extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 11_000_000;
  endfunction

  localparam int Period = 409_200;
  localparam int Length = 10230;

  task automatic latch(bit [63:0] mask, longint unsigned at, output longint unsigned pushed,
                       output int first);
    bit [ 31:0] args[6];
    bit [511:0] ack;
    while (env.fe.core_time < at) @(posedge env.fe_vif.clk);
    args = '{default: 0};
    args[0] = mask[31:0];
    args[1] = {16'd0, mask[47:32]};
    first = env.latches.size();
    pushed = env.fe.core_time;
    env.command(OP_LATCH, args, ACK_OK, ack, "LATCH inside a 10 ms period");
  endtask

  // State at a block start, checked against the signal as generated
  function void check_latch(bit [511:0] record, int channel, longint unsigned pushed,
                            int period_count, ppy_tb_signal signal);
    longint unsigned t = record_time(record);
    bit [63:0] code_beat = record_beat(record, 3);
    real latched = real'(code_beat[45:32]) + real'(code_beat[31:0]) / TwoTo32;
    real error = latched - signal.code_phase(env.fe.time_of(t));
    if (error > Length / 2) error -= Length;
    if (error < -Length / 2) error += Length;
    if (record_channel(record) != channel)
      $error("LATCH record of channel %0d, expected %0d", record_channel(record), channel);
    if (!latch_time_ok(t, pushed)) $error("LATCH at sample %0d, pushed at %0d", t, pushed);
    if (int'(record_beat(record, 5) & 64'hff) != period_count)
      $error(
          "channel %0d: LATCH at %0d has period count %0d, expected %0d",
          channel,
          t,
          record_beat(
              record, 5
          ) & 64'hff,
          period_count
      );
    if (error > 0.1 || error < -0.1)
      $error("channel %0d: latched code phase %.4f chips from the signal", channel, error);
    $display("channel %0d: latched at %0d, period count %0d, code phase off by %.4f chip", channel,
             t, record_beat(record, 5) & 64'hff, error);
  endfunction

  task automatic body();
    bit codes[2][];
    bit overlay[];
    ppy_tb_signal signals[2];
    longint unsigned start;
    longint unsigned epoch;
    longint unsigned pushed[2];
    int first[2];
    int channels[2];
    int idle;
    setup_bands();
    env.set_ctrl(0, 1);
    channels[0] = rng.below(env.num_channels);
    channels[1] = (channels[0] + 1 + rng.below(env.num_channels - 2)) % env.num_channels;
    idle = 0;
    while (idle == channels[0] || idle == channels[1]) idle++;
    foreach (codes[k]) begin
      random_code(codes[k], Length);
      env.load_code(20 + 6 * k, codes[k]);
    end
    epoch = env.fe.core_time + 6000;
    signals[0] = make_signal(codes[0], MOD_TMBOC, L1ChipRate, L1Carrier, 3.1e6, 950.0, 48.0, epoch);
    signals[1] = make_signal(codes[1], MOD_TMBOC, L1ChipRate, L1Carrier, 3.1e6, -1720.0, 48.0,
                             epoch + 150_000);
    // The 20 ms interval spans two overlay bits; equal bits keep its prompt coherent
    random_code(overlay, 1800);
    for (int k = 1; k < 4; k++) overlay[k] = overlay[0];
    signals[0].secondary = overlay;
    random_code(overlay, 1800);
    signals[1].secondary = overlay;
    foreach (signals[k]) env.fe.signals.push_back(signals[k]);
    env.track(channels[0], DescL1c, signals[0], 20, 2, 4, 2, 80, 0, 4, start);
    env.track(channels[1], DescL1c, signals[1], 26, 2, 4, 1, 80, 0, 4, start);

    // First LATCH half way into the interval's first period, the second half way into its
    // second period, with one idle channel in the mask
    latch(64'd1 << channels[0], epoch + 190_000 + 64'(rng.below(20_000)), pushed[0], first[0]);
    latch((64'd1 << channels[0]) | (64'd1 << channels[1]) | (64'd1 << idle),
          epoch + Period + 190_000 + 64'(rng.below(20_000)), pushed[1], first[1]);
    wait_dumps(channels[0], 1, 4_000_000);
    env.drain(2000);

    if (env.latches.size() != 3) begin
      $error("%0d LATCH records, 3 expected", env.latches.size());
    end else begin
      bit [511:0] second[2];
      check_latch(env.latches[0], channels[0], pushed[0], 0, signals[0]);
      second = '{env.latches[1], env.latches[2]};
      if (record_channel(second[0]) != channels[0]) second = '{env.latches[2], env.latches[1]};
      check_latch(second[0], channels[0], pushed[1], 1, signals[0]);
      check_latch(second[1], channels[1], pushed[1], 0, signals[1]);
      if (record_time(second[0]) != record_time(second[1]))
        $error(
            "one LATCH gave records at %0d and %0d", record_time(second[0]), record_time(second[1])
        );
    end

    if (env.dumps.exists(channels[0]) && env.dumps[channels[0]].size() > 0) begin
      bit [511:0] d = env.dumps[channels[0]][0];
      if (record_time(d) != epoch + 2 * Period)
        $error(
            "channel %0d: first dump closes at %0d, the 20 ms interval ends at %0d",
            channels[0],
            record_time(
                d
            ),
            epoch + 2 * Period
        );
    end
    env.check_lock(channels[0], 1, "L1C across two latches");
    env.check_lock(channels[1], 1, "L1C beside it");
  endtask
endclass

// Pushes faster than the dispatcher drains them until one is refused
class ppy_tb_test_queue_overflow extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 3_000_000;
  endfunction

  localparam int MaxPushes = 64;

  task automatic body();
    bit code[];
    bit [31:0] trk[8][6];
    bit [31:0] recfg[8][6];
    bit [31:0] args[6];
    bit [31:0] data;
    bit [511:0] ack;
    longint unsigned now;
    int ids[$];
    int statuses[int];
    int refused_at = -1;
    int level;
    int id;
    int channels = env.num_channels < 8 ? env.num_channels : 8;
    setup_bands();
    env.set_ctrl(0, 1);
    env.write_reg(RegIrqMask, 32'h7f);
    random_code(code, 1023);
    env.load_code(9, code);

    now = env.fe.core_time - 1;
    for (int c = 0; c < channels; c++) begin
      ppy_tb_signal signal = centred_signal(
          code, env.fe.core_time + 3000 + 64'(500 * c), real'(rng.range(-900, 900))
      );
      env.fe.signals.push_back(signal);
      env.trk_args(trk[c], c, DescFixed, signal, 9, 2, 4, 1, 120, 0, 8, now);
      recfg[c] = '{default: 0};
      recfg[c][0] = 32'(c);
      recfg[c][1] = {3'd0, 5'd5, 3'd0, 5'd2, 16'd0};
      recfg[c][5] = common_word5(1, 100, 0, 6);
    end

    // Every TRK makes the channel manager propagate the code phase serially, so the dispatcher
    // falls behind pushes that come every few clocks
    env.axil.max_delay = 0;
    for (int k = 0; k < MaxPushes && refused_at < 0; k++) begin
      int opcode = k < channels ? OP_TRK : OP_RECFG;
      args = k < channels ? trk[k] : recfg[k%channels];
      env.push(8'(opcode), args, id, 1);
      if (id >= 0) ids.push_back(id);
      else refused_at = k;
    end
    env.axil.max_delay = 3;
    if (refused_at < 0) begin
      $error("no push refused in %0d back-to-back pushes", MaxPushes);
      return;
    end

    // The refusal is visible and took nothing
    env.read_reg(RegCmdStatus, data);
    level = int'(data[4:0]);
    $display("queue overflow: %0d pushes accepted before the first refusal, queue level %0d",
             refused_at, level);
    if (refused_at < CMD_QUEUE_DEPTH + 1)
      $error(
          "push %0d refused, %0d must be accepted before the first refusal",
          refused_at + 1,
          CMD_QUEUE_DEPTH + 1
      );
    if (level > CMD_QUEUE_DEPTH) $error("queue level %0d above the depth", level);
    if (int'(data[31:16]) != ids[$])
      $error(
          "CMD_STATUS names command %0d after the refusal, the last accepted was %0d",
          data[31:16],
          ids[$]
      );
    env.expect_reg(RegStatus, 32'(1 << StatusQueueOverflow), 32'(1 << StatusQueueOverflow));
    env.expect_reg(RegIrqStatus, 32'(1 << IrqQueueOverflow), 32'(1 << IrqQueueOverflow));
    if (env.core_vif.irq !== 1) $error("irq low with QUEUE_OVERFLOW raised and enabled");
    foreach (args[a]) env.expect_reg(RegCmdArg0 + 16'(4 * a), args[a]);

    // The next accepted push takes the next ID
    do begin
      env.core_cycles(50);
      env.read_reg(RegCmdStatus, data);
    end while (data[4:0] >= CMD_QUEUE_DEPTH);
    env.push(OP_RECFG, recfg[0], id);
    if (id >= 0) begin
      ids.push_back(id);
      env.expect_reg(RegCmdStatus, 32'(id) << 16, 32'hffff_0000);
    end

    // Both sticky bits clear on a write of one
    env.write_reg(RegStatus, 32'(1 << StatusQueueOverflow));
    env.write_reg(RegIrqStatus, 32'(1 << IrqQueueOverflow));
    env.expect_reg(RegStatus, 0, 32'(1 << StatusQueueOverflow));
    env.expect_reg(RegIrqStatus, 0, 32'(1 << IrqQueueOverflow));

    // One ACK for each accepted push
    foreach (ids[k]) begin
      env.wait_ack(ids[k], ack);
      if (ack != '0) begin
        int status = env.ack_status(ack);
        statuses[status] = statuses.exists(status) ? statuses[status] + 1 : 1;
      end
    end
    foreach (statuses[s])
      $display("queue overflow: %0d ACKs with status %s", statuses[s], status_name(s));
    if (env.acks.size() != ids.size())
      $error("%0d ACKs for %0d accepted pushes", env.acks.size(), ids.size());
    for (int c = 0; c < channels; c++) env.running[c] = 1;
    for (int c = 0; c < channels; c++) env.note_settings(c, 2, 5, 1);
    for (int c = 0; c < channels; c++) wait_dumps(c, ShortCodeLockDumps + 2, 1_500_000);
    for (int c = 0; c < channels; c++) env.check_lock(c, ShortCodeLockDumps, "queue overflow");
  endtask
endclass
