// Top-level tests of code epochs on block edges

// Record checks shared by the epoch tests
virtual class ppy_tb_epoch_test extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  task automatic reach(int block, int offset);
    while (env.fe.core_time < 64'(1024 * block + offset)) @(posedge env.fe_vif.clk);
  endtask

  function int swap_count(int channel);
    return env.swaps.exists(channel) ? env.swaps[channel].size() : 0;
  endfunction

  task automatic wait_swap_count(int channel, int count, longint unsigned timeout);
    longint unsigned limit = env.cycle + timeout;
    while (env.cycle < limit && swap_count(channel) < count) @(posedge env.core_vif.clk);
  endtask

  function void expect_swaps(int channel, longint unsigned times[$], string what);
    int n = swap_count(channel);
    if (n != times.size()) begin
      $error("%s, channel %0d: %0d SWAP records, %0d expected", what, channel, n, times.size());
      return;
    end
    foreach (times[k])
    if (record_time(env.swaps[channel][k]) != times[k])
      $error("%s, channel %0d: swap %0d at %0d, the aimed epoch is %0d", what, channel, k,
             record_time(env.swaps[channel][k]), times[k]);
  endfunction

  function bit [511:0] dump_at(int channel, longint unsigned t);
    if (env.dumps.exists(channel))
      foreach (env.dumps[channel][n])
      if (record_time(env.dumps[channel][n]) == t) return env.dumps[channel][n];
    return '0;
  endfunction

  function bit flag(bit [511:0] record, int position);
    return ((record_flags(record) >> position) & 1) == 1;
  endfunction

  // Per channel and record type the generation never goes back, a SWAP raises it, a dump that
  // opens one is flagged first of generation and no other is, the dump at a swap epoch closes
  // the generation before it, and no record repeats
  function void check_generations(string what);
    int last[string];
    bit seen[string];
    int checks = 0;
    if (env.overflow_total != 0)
      $error("%s: %0d records dropped, the invariants need every record", what,
             env.overflow_total);
    foreach (env.records[n]) begin
      bit [511:0] record = env.records[n];
      int kind = record_type(record);
      int channel = record_channel(record);
      int generation = record_generation(record);
      string stream = $sformatf("%0d/%0d", kind, channel);
      string key = $sformatf("%s/%0d", stream, record_time(record));
      if (!(kind inside {REC_DUMP, REC_UPDATE, REC_SWAP, REC_LATCH})) continue;
      checks++;
      if (seen.exists(key)) $error("%s: %s repeats an earlier record", what, record_name(record));
      seen[key] = 1;
      if (last.exists(stream)) begin
        int step = (generation - last[stream]) & 16'hffff;
        if (step >= 16'h8000)
          $error("%s: %s after generation %0d", what, record_name(record), last[stream]);
        if (kind == REC_SWAP && step == 0)
          $error("%s: %s does not raise the generation", what, record_name(record));
        if (kind inside {REC_DUMP, REC_UPDATE} && step != 0 && !flag(record, FLAG_FIRST_OF_GEN))
          $error("%s: %s opens a generation without the first-of-generation flag", what,
                 record_name(record));
        if (kind inside {REC_DUMP, REC_UPDATE} && step == 0 && flag(record, FLAG_FIRST_OF_GEN))
          $error("%s: %s is flagged first of a generation already open", what,
                 record_name(record));
      end
      last[stream] = generation;
      if (kind == REC_SWAP) begin
        bit [511:0] closing = dump_at(channel, record_time(record));
        if (closing != '0 && ((record_generation(closing) + 1) & 16'hffff) != generation)
          $error("%s: %s follows a dump of generation %0d at its epoch", what,
                 record_name(record), record_generation(closing));
      end
    end
    $display("%s: %0d channel records checked for generations and repeats", what, checks);
  endfunction

  function bit same_record(bit [511:0] a, bit [511:0] b);
    return a[31:0] == b[31:0] && a[511:64] == b[511:64];
  endfunction
endclass

// A 64-chip code at 16 samples a chip and rate 0x1000_0000 has its epochs on the same sample of
// every block, and periods of 1,025 to 1,055 samples put the next epoch inside the replica that
// a slot generates ahead of the prompt. The loop bandwidths are 0 (one channel of +live_dll
// aside), so the words keep their TRK values and the epochs stay where the start phase put them.
class ppy_tb_test_block_start extends ppy_tb_epoch_test;
  ppy_tb_random_coverage coverage;

  function new(ppy_tb_env test_env);
    super.new(test_env);
    coverage = new();
  endfunction

  virtual function longint unsigned cycle_budget();
    return 4_000_000;
  endfunction

  // Code kinds: periods of 1,024, 1,025, 1,030 and 1,055 samples. The rates other than the
  // first are rounded up, so the fraction at each epoch grows by a few hundred LSBs a period
  // and the epochs stay exactly a period apart.
  localparam int Kinds = 4;
  localparam int Kind1024 = 0;
  localparam int Kind1025 = 1;
  localparam int Kind1030 = 2;
  localparam int Kind1055 = 3;
  localparam int KindLength[Kinds] = '{64, 41, 103, 211};
  localparam int KindSpc[Kinds] = '{16, 25, 10, 5};
  localparam bit [31:0] KindRate[Kinds] = '{32'h1000_0000, 32'd171798692, 32'd429496730,
                                            32'd858993460};
  localparam bit [31:0] KindIf[Kinds] = '{32'd3 << 22, 32'd5 << 22, 32'd7 << 22, 32'd9 << 22};
  localparam int DescFirst = 4;

  // Roles of the channels that commands address, and two left alone as references
  localparam int Roles = 8;
  localparam int RoleTcoh = 0;
  localparam int RoleSpacing = 1;
  localparam int RoleLate = 2;
  localparam int RoleEarly = 3;
  localparam int Role1025 = 4;
  localparam int Role1030 = 5;
  localparam int Role1055 = 6;
  localparam int RoleSync = 7;

  localparam longint unsigned Reference = 6 * 1024;
  localparam int StartBlock = 8;
  localparam int Grid = 12;
  localparam longint unsigned ExactCarry = 0;
  localparam longint unsigned LastFraction = 64'h0FFF_C000;
  localparam real CarrierToNoise = 55.0;
  localparam int SyncLength = 20;
  localparam int SecondarySlot = 50;
  localparam int RetaskSlot = 99;
  localparam longint unsigned RetaskEpoch = 1024 * Grid + 1023;
  localparam int LatchOffset = 840;
  localparam int SweepFirst = Grid + 10;
  localparam int SweepSteps = 12;
  localparam int Block1025 = Grid + 20;
  localparam int Block1055 = Grid + 28;
  localparam int FollowTcoh = 4;
  localparam int LiveDll = 255;

  // Plan of every channel, drawn once and used by both runs
  int role_channel[Roles];
  int channel_role[int];
  int plan_kind[];
  longint unsigned plan_epoch[];
  int plan_chip[];
  int plan_fine[];
  longint unsigned plan_epoch_fraction[];
  int plan_d1[];
  int plan_d2[];
  int plan_tcoh[];
  int plan_dll[];
  bit [31:0] plan_doppler[];
  real plan_phase[];
  bit codes[][];
  bit retask_code[];
  bit overlay[];
  int sync_restart_index;

  int latch_blocks[2];
  int end_block;
  bit live_dll;

  // Results of a run
  longint unsigned start_blocks[int];
  int sweep_same;
  int sweep_later;
  longint unsigned wipe_epoch;
  longint unsigned retask_start;

  // Code phase at the reference sample that puts a wrap on the epoch sample with at least the
  // given fraction there. The 18-bit TRK fraction is rounded up, so the fraction at the epoch
  // is the one given plus less than 2^14.
  function void place(int kind, longint unsigned epoch, longint unsigned fraction,
                      output int chip, output int fine, output longint unsigned at_epoch);
    longint unsigned period = longint'(KindLength[kind]) << 32;
    longint unsigned advance = (longint'(KindRate[kind]) * (epoch - Reference)) % period;
    longint unsigned phase = (period - advance + fraction) % period;
    phase = (((phase + 16383) >> 14) << 14) % period;
    chip = int'(phase >> 32);
    fine = int'((phase >> 14) & 64'h3FFFF);
    at_epoch = (phase + advance) % period;
    if (at_epoch >= longint'(KindRate[kind]))
      $error("placement of a kind %0d epoch at %0d leaves fraction %h", kind, epoch, at_epoch);
  endfunction

  function void plan_channel(int channel, int kind, longint unsigned epoch,
                             longint unsigned fraction, int d1, int d2, int tcoh);
    plan_kind[channel] = kind;
    plan_epoch[channel] = epoch;
    plan_d1[channel] = d1;
    plan_d2[channel] = d2;
    plan_tcoh[channel] = tcoh;
    plan_dll[channel] = 0;
    plan_doppler[channel] = hz_to_word(real'(rng.range(-900, 900)));
    plan_phase[channel] = rng.uniform();
    place(kind, epoch, fraction, plan_chip[channel], plan_fine[channel],
          plan_epoch_fraction[channel]);
    random_code(codes[channel], KindLength[kind]);
  endfunction

  // Roles go to channels spread over the slot schedule, in an order drawn from the seed
  function void make_plan();
    int positions[$];
    int n = env.num_channels;
    live_dll = $test$plusargs("live_dll");
    latch_blocks = '{Grid + 3, Block1055};

    plan_kind = new[n];
    plan_epoch = new[n];
    plan_chip = new[n];
    plan_fine = new[n];
    plan_epoch_fraction = new[n];
    plan_d1 = new[n];
    plan_d2 = new[n];
    plan_tcoh = new[n];
    plan_dll = new[n];
    plan_doppler = new[n];
    plan_phase = new[n];
    codes = new[n];

    for (int r = 0; r < Roles; r++) positions.push_back((r * (n - 1) + 3) / 7);
    positions.shuffle();
    foreach (positions[r]) begin
      role_channel[r] = positions[r];
      channel_role[positions[r]] = r;
    end

    plan_channel(role_channel[RoleTcoh], Kind1024, 1024 * Grid, ExactCarry, 2, 4, 1);
    plan_channel(role_channel[RoleSpacing], Kind1024, 1024 * Grid, LastFraction, 2, 4, 1);
    if (live_dll) begin
      plan_channel(role_channel[RoleLate], Kind1024, 1024 * Grid, ExactCarry, 2, 4, 1);
      plan_dll[role_channel[RoleLate]] = LiveDll;
    end else begin
      plan_channel(role_channel[RoleLate], Kind1024, 1024 * Grid + 1023, ExactCarry, 1, 31, 2);
    end
    plan_channel(role_channel[RoleEarly], Kind1024, 1024 * Grid + 1, ExactCarry, 1, 3, 1);
    plan_channel(role_channel[Role1025], Kind1025, 1024 * Block1025, KindRate[Kind1025] / 2,
                 2, 4, 1);
    plan_channel(role_channel[Role1030], Kind1030, 1024 * (Grid + 6), KindRate[Kind1030] / 2,
                 3, 9, 1);
    plan_channel(role_channel[Role1055], Kind1055, 1024 * Block1055, KindRate[Kind1055] / 2,
                 1, 2, 1);
    plan_channel(role_channel[RoleSync], Kind1024, 1024 * Grid, 64'h0800_0000, 2, 4, 1);
    plan_doppler[role_channel[RoleSync]] = 0;
    plan_phase[role_channel[RoleSync]] = 0.02;

    // Every other channel is a reference with its epochs on or next to block starts
    for (int c = 0; c < n; c++) begin
      int kind = c % Kinds;
      int d1 = rng.range(0, 4);
      int d2 = rng.range(d1, 31);
      int tcoh = rng.range(1, 3);
      if (channel_role.exists(c)) continue;
      if (kind == Kind1024) begin
        case ((c / Kinds) % 5)
          0: plan_channel(c, kind, 1024 * Grid, ExactCarry, d1, d2, tcoh);
          1: plan_channel(c, kind, 1024 * Grid, LastFraction, d1, d2, tcoh);
          2: plan_channel(c, kind, 1024 * Grid + 1023, ExactCarry, d1, d2, tcoh);
          3: plan_channel(c, kind, 1024 * Grid + 1, ExactCarry, d1, d2, tcoh);
          default: plan_channel(c, kind, 1024 * Grid, longint'(rng.below(1 << 28)), d1, d2, tcoh);
        endcase
      end else begin
        plan_channel(c, kind, 1024 * (Grid + rng.range(0, 24)), longint'(rng.below(
                     KindRate[kind] - (1 << 15))), d1, d2, tcoh);
      end
    end

    random_code(retask_code, 64);

    // A secondary code whose correlation at every other delay stays well below the peak
    do random_code(overlay, SyncLength); while (worst_sidelobe(overlay) > SyncLength / 2 - 2);
    sync_restart_index = SyncLength - 4 + rng.below(2);

    // The wipe takes the first epoch after the job whose index plus the delay is 0
    wipe_epoch = 1024 * (Grid + 2 + 2 * SyncLength - sync_restart_index);
    end_block = int'(wipe_epoch / 1024) + SyncLength + 8;
  endfunction

  function int worst_sidelobe(const ref bit code[]);
    int worst = 0;
    for (int delay = 1; delay < code.size(); delay++) begin
      int sum = 0;
      foreach (code[j]) sum += (code[j] ^ code[(j+delay)%code.size()]) ? -1 : 1;
      if (sum < 0) sum = -sum;
      if (sum > worst) worst = sum;
    end
    return worst;
  endfunction

  // Signal whose code phase runs half a sample ahead of the channel's NCO
  function ppy_tb_signal plan_signal(int channel, bit retask);
    ppy_tb_signal signal = new();
    int kind = retask ? Kind1024 : plan_kind[channel];
    real chips_per_sample = real'(KindRate[kind]) / TwoTo32;
    longint unsigned epoch = retask ? RetaskEpoch : plan_epoch[channel];
    longint unsigned fraction = retask ? 0 : plan_epoch_fraction[channel];
    if (retask) signal.code = retask_code;
    else signal.code = codes[channel];
    signal.modulation = MOD_BPSK;
    signal.chip_rate_hz = chips_per_sample * SampleRateHz;
    if (!retask && plan_dll[channel] != 0) signal.chip_rate_hz *= 1.000002;
    signal.rf_hz = 0.0;
    signal.if_hz = real'(KindIf[kind]) / TwoTo32 * SampleRateHz;
    signal.doppler_hz = retask ? 0.0 : real'($signed(plan_doppler[channel])) / TwoTo32 *
        SampleRateHz;
    signal.phase_at_zero = retask ? 0.5 : plan_phase[channel];
    signal.amplitude = amplitude_for(CarrierToNoise);
    signal.chips_at_zero = real'(fraction) / TwoTo32 + 0.5 * chips_per_sample -
        signal.chip_rate_hz * real'(epoch) / SampleRateHz;
    if (!retask && channel == role_channel[RoleSync]) begin
      // The period that opens at the grid block has index offset, the restart two periods on
      signal.secondary = overlay;
      signal.secondary_offset = (sync_restart_index - 2 + SyncLength) % SyncLength;
    end
    return signal;
  endfunction

  task automatic set_descriptors();
    for (int kind = 0; kind < Kinds; kind++) begin
      int index = DescFirst + kind;
      env.descriptor_spc[index] = KindSpc[kind];
      env.write_reg(16'(desc_addr(index, 0)), {26'd0, 6'(KindSpc[kind])});
      env.write_reg(16'(desc_addr(index, 1)), KindRate[kind]);
      env.write_reg(16'(desc_addr(index, 2)), KindIf[kind]);
      env.write_reg(16'(desc_addr(index, 3)), 32'd0);
      env.write_reg(16'(desc_addr(index, 4)), 32'd0);
    end
  endtask

  // Pushes that aim at the epoch on sample 0 of the block being received, after every slot of
  // the block before and early enough to be taken before that block's processing starts
  function int push_offset(int role);
    return 700 + 15 * role;
  endfunction

  // Clock of the slot read of a channel, in samples after the block's last sample, less the
  // few samples from the push to the commit
  function int slot_offset(int channel);
    return (3 + 136 * channel + 16) / 10 - 12;
  endfunction

  // Commands

  task automatic trk(int channel, bit retask, output longint unsigned start);
    bit [31:0] args[6];
    bit [511:0] ack;
    int kind = retask ? Kind1024 : plan_kind[channel];
    int chip = plan_chip[channel];
    int fine = plan_fine[channel];
    int slot = retask ? RetaskSlot : 100 + channel;
    int d1 = retask ? 4 : plan_d1[channel];
    int d2 = retask ? 8 : plan_d2[channel];
    int tcoh = retask ? 2 : plan_tcoh[channel];
    bit [31:0] doppler = retask ? 32'd0 : plan_doppler[channel];
    longint unsigned at_epoch;
    if (retask) place(Kind1024, RetaskEpoch, ExactCarry, chip, fine, at_epoch);
    args[0] = {8'd0, 8'(slot), 4'd0, 1'b0, 3'(DescFirst + kind), 2'd0, 6'(channel)};
    args[1] = {3'd0, 5'(d2), 3'd0, 5'(d1), 2'd0, 14'(KindLength[kind])};
    args[2] = {14'(chip), 18'(fine)};
    args[3] = doppler;
    args[4] = 32'(Reference);
    args[5] = common_word5(tcoh, 0, 0, retask ? 0 : plan_dll[channel]);
    env.command(OP_TRK, args, ACK_OK, ack, $sformatf("TRK channel %0d", channel));
    start = env.ack_start_block(ack);
  endtask

  task automatic recfg(int channel, bit secondary_epoch, int d1, int d2, int tcoh,
                       output bit [511:0] ack, input string what);
    bit [31:0] args[6];
    args = '{default: 0};
    args[0] = {23'd0, secondary_epoch, 2'd0, 6'(channel)};
    args[1] = {3'd0, 5'(d2), 3'd0, 5'(d1), 16'd0};
    args[5] = common_word5(tcoh, 0, 0, 0);
    env.command(OP_RECFG, args, ACK_OK, ack, what);
  endtask

  task automatic latch_all(string what);
    bit [31:0] args[6];
    bit [511:0] ack;
    args = '{default: 0};
    args[0] = 32'hffff_ffff;
    args[1] = 32'h0000_ffff;
    env.command(OP_LATCH, args, ACK_OK, ack, what);
  endtask

  // Roles

  // tcoh 1 to 3 at an epoch on sample 0, then to 2 one period into a 3-period interval
  task automatic run_tcoh(int channel);
    bit [511:0] ack;
    reach(Grid + 2, push_offset(RoleTcoh));
    recfg(channel, 0, 2, 4, 3, ack, "RECFG to tcoh 3");
    reach(Grid + 6, push_offset(RoleTcoh));
    recfg(channel, 0, 3, 7, 2, ack, "RECFG to tcoh 2 inside an interval");
  endtask

  // A spacing change at an epoch on sample 0, then RECFGs swept across the channel's slot
  task automatic run_spacing(int channel);
    bit [511:0] ack;
    reach(Grid + 2, push_offset(RoleSpacing));
    recfg(channel, 0, 5, 31, 1, ack, "RECFG to spacings 5 and 31");
    for (int step = 0; step < SweepSteps; step++) begin
      int block = SweepFirst + 2 * step;
      int offset = slot_offset(channel) - 48 + 96 * step / (SweepSteps - 1);
      int swaps_before;
      longint unsigned swap_time;
      reach(block + 1, offset);
      swaps_before = swap_count(channel);
      recfg(channel, 0, 1 + step % 4, 8 + step, 1, ack, $sformatf(
            "RECFG sweep step %0d at block offset %0d", step, offset));
      wait_swap_count(channel, swaps_before + 1, 4 * 10240);
      if (swap_count(channel) <= swaps_before) begin
        $error("channel %0d: no SWAP after sweep step %0d", channel, step);
        continue;
      end
      swap_time = record_time(env.swaps[channel][$]);
      if (swap_time == 64'(1024 * block)) sweep_same++;
      else if (swap_time == 64'(1024 * (block + 1))) sweep_later++;
      else
        $error("channel %0d: sweep step %0d swapped at %0d, epochs at %0d and %0d", channel, step,
               swap_time, 1024 * block, 1024 * (block + 1));
    end
  endtask

  // A tcoh change at an epoch on sample 1, a STOP, and a new task with its epochs on sample
  // 1,023, which takes a spacing change there
  task automatic run_early(int channel);
    bit [31:0] args[6];
    bit [511:0] ack;
    reach(Grid + 2, push_offset(RoleEarly));
    recfg(channel, 0, 1, 3, 2, ack, "RECFG to tcoh 2 at sample 1");
    reach(Grid + 4, push_offset(RoleEarly));
    args = '{default: 0};
    args[0] = 32'(channel);
    env.command(OP_STOP, args, ACK_OK, ack, "STOP");
    reach(Grid + 6, push_offset(RoleEarly));
    trk(channel, 1, retask_start);
    reach(Grid + 9, push_offset(RoleEarly));
    recfg(channel, 0, 6, 30, 2, ack, "RECFG of the spacings at sample 1,023");
  endtask

  // tcoh 1 to 2 at the block-start epoch of a period longer than a block, after a block that
  // holds no epoch
  task automatic run_long_period(int channel, int role, int block, int d1, int d2);
    bit [511:0] ack;
    reach(block - 1, push_offset(role));
    recfg(channel, 0, d1, d2, 2, ack, $sformatf("RECFG at the epoch on block %0d", block));
  endtask

  // SYNC restarting on sample 0, a spacing RECFG during the job, the wipe and follow-on at a
  // secondary epoch, and a RECFG at the next secondary epoch
  task automatic run_sync(int channel);
    bit [31:0] args[6];
    bit [511:0] ack;
    reach(Grid + 2, push_offset(RoleSync));
    args = '{default: 0};
    args[0] = 32'(channel);
    args[1] = {1'b0, 3'd1, 1'b0, 11'(SyncLength), 6'd0, 10'(SecondarySlot)};
    args[5] = common_word5(FollowTcoh, 0, 0, 0);
    env.command(OP_SYNC, args, ACK_OK, ack, "SYNC 20 bits K 1");
    reach(Grid + 10, push_offset(RoleSync));
    recfg(channel, 0, 3, 31, 1, ack, "RECFG of the spacings during the sync job");
    wait_swap_count(channel, 3, 40 * 10240);
    if (swap_count(channel) < 3) return;
    reach(int'(record_time(env.swaps[channel][2]) / 1024) + 4, push_offset(RoleSync));
    recfg(channel, 1, 3, 31, 5, ack, "RECFG at the secondary epoch");
  endtask

  // One run from a core reset. Without commands only the TRKs and LATCHes go in, which gives the
  // reference for the channels that no command addresses.
  task automatic one_run(bit with_commands);
    longint unsigned start;
    env.set_ctrl(0, 1);
    set_descriptors();
    for (int c = 0; c < env.num_channels; c++) env.load_code(100 + c, codes[c]);
    env.load_code(RetaskSlot, retask_code);
    env.load_secondary(SecondarySlot, overlay);
    env.fe.signals.delete();
    for (int c = 0; c < env.num_channels; c++) env.fe.signals.push_back(plan_signal(c, 0));
    env.fe.signals.push_back(plan_signal(role_channel[RoleEarly], 1));
    start_blocks.delete();
    sweep_same = 0;
    sweep_later = 0;
    retask_start = 0;

    if (env.fe.core_time > 1024 * StartBlock) $error("set-up ran past block %0d", StartBlock);

    // Each TRK goes in well clear of its channel's slot, so both runs get the same start blocks
    for (int c = 0; c < env.num_channels; c++) begin
      reach(StartBlock + c / 12, (3 + 136 * c) / 10 + 100);
      trk(c, 0, start);
      start_blocks[c] = start;
    end

    fork
      begin
        fork
          begin
            reach(latch_blocks[0], LatchOffset);
            latch_all("LATCH all at an epoch on sample 0");
            reach(latch_blocks[1], LatchOffset);
            latch_all("LATCH all at the 1,055-sample swap epoch");
          end
        join_none
        if (with_commands) begin
          fork
            run_tcoh(role_channel[RoleTcoh]);
            run_spacing(role_channel[RoleSpacing]);
            run_early(role_channel[RoleEarly]);
            run_long_period(role_channel[Role1025], Role1025, Block1025, 2, 5);
            run_long_period(role_channel[Role1055], Role1055, Block1055, 3, 6);
            run_sync(role_channel[RoleSync]);
          join_none
        end
        wait fork;
      end
    join

    reach(end_block, 0);
  endtask

  // Checks

  function void check_aims();
    int channel;
    bit [511:0] record;
    longint unsigned restart = 1024 * (Grid + 2);
    longint unsigned times[$];

    channel = role_channel[RoleTcoh];
    times = {1024 * (Grid + 2), 1024 * (Grid + 6)};
    expect_swaps(channel, times, "tcoh RECFGs");
    record = dump_at(channel, 1024 * (Grid + 6));
    if (record == '0 || !flag(record, FLAG_TRUNCATED))
      $error("channel %0d: no truncated dump at the swap on sample 0 of block %0d", channel,
             Grid + 6);

    channel = role_channel[RoleSpacing];
    if (swap_count(channel) == 0 || record_time(env.swaps[channel][0]) != 1024 * (Grid + 2))
      $error("channel %0d: the spacing RECFG did not swap on sample 0 of block %0d", channel,
             Grid + 2);
    $display("channel %0d: %0d sweep swaps at the epoch of the block in processing, %0d a block \
later", channel, sweep_same, sweep_later);
    if (sweep_same == 0 || sweep_later == 0)
      $error("channel %0d: the sweep did not reach both sides of the slot", channel);

    channel = role_channel[RoleEarly];
    times = {1024 * (Grid + 2) + 1, 1024 * (Grid + 9) + 1023};
    expect_swaps(channel, times, "RECFGs at samples 1 and 1,023");
    if (retask_start == 0 || retask_start > Grid + 8)
      $error("channel %0d: the new task starts at block %0d", channel, retask_start);

    times = {1024 * Block1025};
    expect_swaps(role_channel[Role1025], times, "1,025-sample period");
    times = {1024 * Block1055};
    expect_swaps(role_channel[Role1055], times, "1,055-sample period");

    channel = role_channel[RoleSync];
    times = {restart, 1024 * (Grid + 10), wipe_epoch, wipe_epoch + 1024 * SyncLength};
    expect_swaps(channel, times, "sync");
    if (swap_count(channel) >= 3 && env.swaps[channel][2][2*64+4] != 1'b1)
      $error("channel %0d: the wipe SWAP lacks the secondary-epoch condition", channel);
    if (!env.syncs.exists(channel)) $error("channel %0d: no SYNC record", channel);
    else begin
      bit [63:0] result = record_beat(env.syncs[channel][0], 2);
      if (int'(result[10:0]) != sync_restart_index || result[16] != 1'b0)
        $error("channel %0d: SYNC delay %0d polarity %0d, the generator has index %0d at the \
restart and a positive prompt", channel, result[10:0], result[16], sync_restart_index);
      if (record_time(env.syncs[channel][0]) != restart + 1024)
        $error("channel %0d: SYNC record at %0d, the first period ends at %0d", channel,
               record_time(env.syncs[channel][0]), restart + 1024);
    end
  endfunction

  // Every running channel latched on one block start, the one aimed at
  function void check_latches();
    int count[int];
    foreach (env.latches[n]) begin
      longint unsigned t = record_time(env.latches[n]);
      int block = int'(t / 1024);
      if (t % 1024 != 0 || (block != latch_blocks[0] && block != latch_blocks[1]))
        $error("%s: not on block %0d or %0d", record_name(env.latches[n]), latch_blocks[0],
               latch_blocks[1]);
      count[block]++;
    end
    foreach (latch_blocks[k])
    if (!count.exists(latch_blocks[k]) || count[latch_blocks[k]] != env.num_channels)
      $error("%0d LATCH records on block %0d, %0d channels run", count.exists(latch_blocks[k]
             ) ? count[latch_blocks[k]] : 0, latch_blocks[k], env.num_channels);
  endfunction

  // Dumps and latches of the channels that no command addressed, against the run without
  // commands. Records from the block before the final STOPs on are left out, because a STOP
  // may land either side of a slot.
  function void compare_runs();
    int compared = 0;
    foreach (second_records[c]) begin
      if (!first_records.exists(c) || second_records[c].size() != first_records[c].size()) begin
        $error("channel %0d: %0d dumps and latches with the commands, %0d without", c,
               second_records[c].size(), first_records.exists(c) ? first_records[c].size() : 0);
        continue;
      end
      foreach (second_records[c][k]) begin
        if (!same_record(second_records[c][k], first_records[c][k]))
          $error("channel %0d: %s differs from the run without commands (%s)", c, record_name(
                 second_records[c][k]), record_name(first_records[c][k]));
        compared++;
      end
    end
    $display("unaddressed channels: %0d dumps and latches identical in both runs", compared);
    if (compared == 0) $error("no record of an unaddressed channel to compare");
  endfunction

  function void collect_unaddressed(bit second);
    if (second) second_records.delete();
    else first_records.delete();
    foreach (env.records[n]) begin
      int c = record_channel(env.records[n]);
      if (!(record_type(env.records[n]) inside {REC_DUMP, REC_LATCH})) continue;
      if (channel_role.exists(c) && channel_role[c] != RoleLate && channel_role[c] != Role1030)
        continue;
      if (record_time(env.records[n]) >= 64'(1024 * (end_block - 1))) continue;
      if (second) second_records[c].push_back(env.records[n]);
      else first_records[c].push_back(env.records[n]);
    end
  endfunction

  longint unsigned first_starts[int];
  bit [511:0] first_records[int][$];
  bit [511:0] second_records[int][$];

  task automatic body();
    string late_name;
    make_plan();
    late_name = live_dll ? "live DLL" : "late";
    $display("roles: tcoh %0d, spacing %0d, %s %0d, early %0d, 1025 %0d, 1030 %0d, 1055 %0d, \
sync %0d", role_channel[RoleTcoh], role_channel[RoleSpacing], late_name,
             role_channel[RoleLate],
             role_channel[RoleEarly], role_channel[Role1025], role_channel[Role1030],
             role_channel[Role1055], role_channel[RoleSync]);

    // The reference run goes first
    one_run(0);
    env.finish();
    check_generations("run without commands");
    first_starts = start_blocks;
    collect_unaddressed(0);
    env.reset_all();
    env.setup_ring(env.ring_base, env.ring_size_log2);
    one_run(1);
  endtask

  virtual function void after_finish();
    check_aims();
    check_latches();
    check_generations("run with commands");
    if (first_starts != start_blocks) $error("start blocks differ between the runs");
    collect_unaddressed(1);
    compare_runs();
    if (live_dll) check_live_dll();
    sample_swaps();
  endfunction

  // The swap cover points of the random test, for the kinds of swap that this test places
  function void sample_swaps();
    foreach (env.swaps[c])
    foreach (env.swaps[c][k]) begin
      bit [511:0] swap = env.swaps[c][k];
      bit [511:0] closing = dump_at(c, record_time(swap));
      longint unsigned t = record_time(swap);
      int kind = swap[2*64+4] ? ppy_tb_random_coverage::SwapRecfgSecondary :
          ppy_tb_random_coverage::SwapRecfgCode;
      int epoch = t % 1024 == 0 ? ppy_tb_random_coverage::EpochBlockStart :
          (t % 8 == 0 ? ppy_tb_random_coverage::EpochGroupEdge :
           ppy_tb_random_coverage::EpochInsideGroup);
      if (c == role_channel[RoleSync] && k == 0) kind = ppy_tb_random_coverage::SwapRestart;
      if (c == role_channel[RoleSync] && k == 2) kind = ppy_tb_random_coverage::SwapWipe;
      coverage.swap_cg.sample(kind, epoch);
      coverage.truncation_cg.sample(kind, closing != '0 && flag(closing, FLAG_TRUNCATED));
    end
  endfunction

  // The code loop pushes against the limit, because the signal runs 2 ppm faster than the
  // largest word that TRK admits
  function void check_live_dll();
    int channel = role_channel[RoleLate];
    int at_limit = 0;
    int below = 0;
    foreach (env.records[n]) begin
      bit [63:0] words = record_beat(env.records[n], 2);
      if (record_type(env.records[n]) != REC_UPDATE || record_channel(env.records[n]) != channel)
        continue;
      if (words[63:32] == KindRate[Kind1024]) at_limit++;
      else if (words[63:32] < KindRate[Kind1024]) below++;
      else $error("%s: code rate %h above the limit", record_name(env.records[n]), words[63:32]);
    end
    $display("live DLL on channel %0d: %0d updates at the limit, %0d below it", channel, at_limit,
             below);
    if (at_limit == 0) $error("live DLL on channel %0d never reached the limit", channel);
  endfunction
endclass

function automatic ppy_tb_test make_epoch_test(string name, ppy_tb_env env);
  ppy_tb_test_block_start block_start;
  if (name != "block_start_epochs") return null;
  block_start = new(env);
  return block_start;
endfunction
