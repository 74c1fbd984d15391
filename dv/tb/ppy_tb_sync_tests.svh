// Top-level secondary code synchronization tests

// Most sync tests run on a short primary, because a job of K x Ns periods at 1 ms or 10 ms is
// more than the simulation can afford. The TRK rate rule allows any code whose period lasts at
// least one block, and a 256-chip code at 10.23 Mcps lasts exactly one block (1,024 samples).
// Descriptor 3 has no carrier aiding and the signals have no code Doppler, so the epochs stay on
// the grid that the generator puts them on.
virtual class ppy_tb_test_sync extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  // Signal whose code epoch falls half a sample after epoch_sample, with its secondary index at
  // that epoch given
  function ppy_tb_signal sync_signal(const ref bit primary[], const ref bit overlay[],
                                     input longint unsigned epoch_sample, int index_at_epoch,
                                     real cn0_dbhz);
    ppy_tb_signal signal = make_signal(
        primary,
        MOD_BPSK,
        L5ChipRate,
        0.0,
        0.7e6,
        real'(rng.range(
            -900, 900
        )),
        cn0_dbhz,
        epoch_sample
    );
    signal.chips_at_zero += 0.125;
    signal.secondary = overlay;
    signal.secondary_offset = index_at_epoch;
    return signal;
  endfunction

  function void sync_args(output bit [31:0] args[6], input int channel, int slot, int length, int k,
                          int tcoh, int pll_bw, int fll_bw, int dll_bw);
    args = '{default: 0};
    args[0] = 32'(channel);
    args[1] = {1'b0, 3'(k), 1'b0, 11'(length), 6'd0, 10'(slot)};
    args[5] = common_word5(tcoh, pll_bw, fll_bw, dll_bw);
  endfunction

  task automatic sync(int channel, int slot, int length, int k, int tcoh, int pll_bw, int fll_bw,
                      int dll_bw, int expect_status, output bit [511:0] ack, input string what);
    bit [31:0] args[6];
    sync_args(args, channel, slot, length, k, tcoh, pll_bw, fll_bw, dll_bw);
    env.command(OP_SYNC, args, expect_status, ack, what);
  endtask

  task automatic recfg(int channel, bit secondary_epoch, int d1, int d2, int tcoh, int pll_bw,
                       int fll_bw, int dll_bw, int expect_status, output bit [511:0] ack,
                       input string what);
    bit [31:0] args[6];
    args = '{default: 0};
    args[0] = {23'd0, secondary_epoch, 2'd0, 6'(channel)};
    args[1] = {3'd0, 5'(d2), 3'd0, 5'(d1), 16'd0};
    args[5] = common_word5(tcoh, pll_bw, fll_bw, dll_bw);
    env.command(OP_RECFG, args, expect_status, ack, what);
  endtask

  task automatic wait_swaps(int channel, int count, longint unsigned timeout);
    longint unsigned limit = env.cycle + timeout;
    while (env.cycle < limit && (!env.swaps.exists(
        channel
    ) || env.swaps[channel].size() < count))
      @(posedge env.core_vif.clk);
    if (!env.swaps.exists(channel) || env.swaps[channel].size() < count)
      $error(
          "channel %0d: %0d SWAP records after %0d core clocks, %0d expected",
          channel,
          env.swaps.exists(
              channel
          ) ? env.swaps[channel].size() : 0,
          timeout,
          count
      );
  endtask

  task automatic wait_sync_record(int channel, longint unsigned timeout);
    longint unsigned limit = env.cycle + timeout;
    while (env.cycle < limit && !env.syncs.exists(channel)) @(posedge env.core_vif.clk);
    if (!env.syncs.exists(channel))
      $error("channel %0d: no SYNC record after %0d core clocks", channel, timeout);
  endtask

  function int wiped_dumps(int channel);
    int count = 0;
    if (env.dumps.exists(channel))
      foreach (env.dumps[channel][n]) if (flag(env.dumps[channel][n], FLAG_WIPED)) count++;
    return count;
  endfunction

  task automatic wait_wiped_dumps(int channel, int count, longint unsigned timeout);
    longint unsigned limit = env.cycle + timeout;
    while (env.cycle < limit && wiped_dumps(channel) < count) @(posedge env.core_vif.clk);
    if (wiped_dumps(channel) < count)
      $error(
          "channel %0d: %0d wiped dumps after %0d core clocks, %0d expected",
          channel,
          wiped_dumps(
              channel
          ),
          timeout,
          count
      );
  endtask

  // Core clocks for a number of code periods of the given length in samples
  function longint unsigned clocks_for(longint unsigned periods, longint unsigned period);
    return periods * period * 10 + 200_000;
  endfunction

  function int index_at(ppy_tb_signal signal, bit [511:0] record);
    return signal.secondary_index_at_epoch(env.fe.time_of(record_time(record)));
  endfunction

  function bit flag(bit [511:0] record, int position);
    return ((record_flags(record) >> position) & 1) == 1;
  endfunction

  // A finished sync against the generator. The job's first period starts at the restart swap,
  // so the delay is the secondary index there. The polarity is the sign of the job's prompts
  // against the generator's secondary bits, which is how the carrier loop happened to lock.
  // The wipe swap lies on an epoch at index 0, and the dumps after it are wiped, tcoh periods
  // apart.
  function void check_sync_truth(int channel, ppy_tb_signal signal, int length, int k,
                                 int restart_swap, int wipe_swap, int tcoh, int period);
    bit [511:0] restart;
    bit [511:0] wipe;
    bit [511:0] result;
    int wiped = 0;
    longint unsigned previous;
    if (!env.swaps.exists(channel) || env.swaps[channel].size() <= wipe_swap) begin
      $error("channel %0d: no restart and wipe swaps to check", channel);
      return;
    end
    if (!env.syncs.exists(channel)) begin
      $error("channel %0d: no SYNC record to check", channel);
      return;
    end
    restart = env.swaps[channel][restart_swap];
    wipe = env.swaps[channel][wipe_swap];
    result = env.syncs[channel][$];
    if (int'(record_beat(result, 2) & 64'h7ff) != index_at(signal, restart))
      $error(
          "channel %0d: SYNC delay %0d, the generator's secondary index at the restart %0d is %0d",
          channel,
          record_beat(
              result, 2
          ) & 64'h7ff,
          record_time(
              restart
          ),
          index_at(
              signal, restart
          )
      );
    if (record_time(result) != record_time(restart) + 64'(period))
      $error(
          "channel %0d: SYNC record names the epoch %0d, the first period ends at %0d",
          channel,
          record_time(
              result
          ),
          record_time(
              restart
          ) + 64'(period)
      );
    if (index_at(signal, wipe) != 0)
      $error(
          "channel %0d: wipe at %0d, where the generator's secondary index is %0d",
          channel,
          record_time(
              wipe
          ),
          index_at(
              signal, wipe
          )
      );
    if ((record_time(
            wipe
        ) - record_time(
            restart
        )) / period < k * length || (record_time(
            wipe
        ) - record_time(
            restart
        )) / period > (k + 1) * length + 1)
      $error(
          "channel %0d: wipe %0d periods after the restart, the job takes %0d",
          channel,
          (record_time(
              wipe
          ) - record_time(
              restart
          )) / period,
          k * length
      );
    begin
      longint signed sum = 0;
      foreach (env.dumps[channel][n]) begin
        bit [511:0] d = env.dumps[channel][n];
        longint unsigned t = record_time(d);
        bit [63:0] prompt = record_beat(d, 4);
        int index;
        if (t <= record_time(restart) || t > record_time(restart) + 64'(k * length * period))
          continue;
        index = (signal.secondary_index_at_epoch(env.fe.time_of(t)) + length - 1) % length;
        if (signal.secondary[index]) sum -= longint'($signed(prompt[31:0]));
        else sum += longint'($signed(prompt[31:0]));
      end
      if (((record_beat(result, 2) >> 16) & 1) != 64'(sum < 0))
          $error("channel %0d: SYNC polarity %0d, the job's prompts against the generator's bits \
sum to %0d", channel, (record_beat(result, 2) >> 16) & 1, sum);
    end
    $display(
        "channel %0d: restart at %0d, SYNC delay %0d polarity %0d peak %0d second %0d, wipe at %0d",
        channel, record_time(restart), record_beat(result, 2) & 64'h7ff, (record_beat(result, 2
        ) >> 16) & 1, record_beat(result, 3) & 64'hffff_ffff, record_beat(result, 4
        ) & 64'hffff_ffff, record_time(wipe));

    previous = record_time(wipe);
    foreach (env.dumps[channel][n]) begin
      bit [511:0] d = env.dumps[channel][n];
      if (record_time(d) <= record_time(wipe)) begin
        if (flag(d, FLAG_WIPED))
          $error("channel %0d: dump at %0d wiped before the wipe swap", channel, record_time(d));
        continue;
      end
      if (!flag(d, FLAG_WIPED))
        $error(
            "channel %0d: dump at %0d after the wipe is not flagged wiped", channel, record_time(d)
        );
      if (wiped == 0 && !flag(d, FLAG_FIRST_OF_GEN))
        $error("channel %0d: first dump after the wipe is not first of generation", channel);
      if (wiped == 0 && record_time(d) - previous != 64'(tcoh * period))
        $error(
            "channel %0d: first wiped dump %0d samples after the wipe, %0d expected",
            channel,
            record_time(
                d
            ) - previous,
            tcoh * period
        );
      previous = record_time(d);
      wiped++;
    end
    if (wiped == 0) $error("channel %0d: no dump after the wipe", channel);
  endfunction
endclass

// L5Q-like pilot: 20-bit secondary, K = 2, then 20 periods a dump, then a RECFG at the secondary
// epoch to 100 periods. The primary is the one-block code.
class ppy_tb_test_sync_l5q extends ppy_tb_test_sync;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  localparam int Period = 1024;
  localparam int Length = 20;

  virtual function longint unsigned cycle_budget();
    return 13_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit overlay[];
    bit [511:0] ack;
    ppy_tb_signal signal;
    longint unsigned start;
    longint unsigned grid;
    longint unsigned push_epoch;
    int channel = rng.below(env.num_channels);
    int restart_index = Length - 6 - rng.below(3);
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 256);
    env.load_code(9, code);
    random_code(overlay, Length);
    env.load_secondary(40, overlay);

    // SYNC goes in 600 samples after epoch 6, so the restart takes epoch 7. Its index is set six
    // to eight periods short of a secondary epoch, so the BUSY window between the result and the
    // wipe lasts several blocks.
    grid = env.fe.core_time + 3000;
    push_epoch = grid + 6 * Period;
    signal = sync_signal(code, overlay, grid, (restart_index - 7 + 10 * Length) % Length, 55.0);
    env.fe.signals.push_back(signal);
    env.track(channel, DescFixed, signal, 9, 2, 4, 1, 120, 0, 8, start);
    while (env.fe.core_time < push_epoch + 600) @(posedge env.fe_vif.clk);
    sync(channel, 40, Length, 2, 20, 100, 0, 8, ACK_OK, ack, "SYNC L5Q K 2 then tcoh 20");
    wait_swaps(channel, 1, clocks_for(2, Period));

    // Between the result and the wipe the shadow is busy
    wait_sync_record(channel, clocks_for(2 * Length + 2, Period));
    begin
      bit [31:0] args[6];
      int id;
      args = '{default: 0};
      args[0] = 32'(channel);
      args[1] = {3'd0, 5'd4, 3'd0, 5'd2, 16'd0};
      args[5] = common_word5(1, 90, 0, 8);
      env.push(OP_RECFG, args, id);
      env.wait_ack(id, ack);
      wait_swaps(channel, 2, clocks_for(Length + 2, Period));
      if (ack != '0 && env.swaps[channel].size() >= 2 && record_time(
              ack
          ) + 2048 < record_time(
              env.swaps[channel][1]
          ) && env.ack_status(
              ack
          ) != ACK_BUSY)
        $error(
            "RECFG at %0d, before the wipe at %0d: status %s, BUSY expected",
            record_time(
                ack
            ),
            record_time(
                env.swaps[channel][1]
            ),
            status_name(
                env.ack_status(ack)
            )
        );
      if (ack != '0 && env.swaps[channel].size() >= 2 &&
          record_time(ack) + 2048 >= record_time(env.swaps[channel][1]))
        $error("RECFG acknowledged at %0d, too close to the wipe at %0d to test BUSY",
               record_time(ack), record_time(env.swaps[channel][1]));
    end
    wait_wiped_dumps(channel, 1, clocks_for(20 + 2, Period));
    check_sync_truth(channel, signal, Length, 2, 0, 1, 20, Period);

    // 100 periods a dump from the next secondary epoch
    recfg(channel, 1, 2, 4, 100, 40, 0, 8, ACK_OK, ack, "RECFG at the secondary epoch to tcoh 100");
    wait_swaps(channel, 3, clocks_for(Length + 1, Period));
    if (env.swaps.exists(channel) && env.swaps[channel].size() >= 3) begin
      bit [511:0] swap = env.swaps[channel][2];
      longint unsigned swap_time = record_time(swap);
      longint unsigned limit = env.cycle + clocks_for(101, Period);
      if (index_at(signal, swap) != 0)
        $error(
            "channel %0d: RECFG swap at %0d, where the generator's secondary index is %0d",
            channel,
            swap_time,
            index_at(
                signal, swap
            )
        );
      if (((record_beat(swap, 2) >> 4) & 1) != 1)
        $error("channel %0d: SWAP of a secondary-epoch RECFG without the condition bit", channel);
      // The dump that closes at the swap may be read after the SWAP record
      while (env.cycle < limit && last_dump_time(channel) <= swap_time) @(posedge env.core_vif.clk);
      if (last_dump_time(channel) <= swap_time)
        $error("channel %0d: no dump after the swap to 100 periods at %0d", channel, swap_time);
      else begin
        bit [511:0] d = env.dumps[channel][$];
        if (record_time(d) != swap_time + 100 * Period)
          $error(
              "channel %0d: 100-period dump at %0d, expected %0d",
              channel,
              record_time(
                  d
              ),
              swap_time + 100 * Period
          );
        if (!flag(d, FLAG_WIPED)) $error("channel %0d: 100-period dump is not wiped", channel);
        env.note_settings(channel, 2, 4, 100);
        env.check_lock(channel, 1, "L5Q at 100 periods");
      end
    end
  endtask
endclass

// E5aQ-like pilot: 100-bit secondary, K = 1, then 20 periods a dump, on the one-block primary
class ppy_tb_test_sync_e5aq extends ppy_tb_test_sync;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  localparam int Period = 1024;
  localparam int Length = 100;

  virtual function longint unsigned cycle_budget();
    return 10_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit overlay[];
    bit [511:0] ack;
    ppy_tb_signal signal;
    longint unsigned start;
    longint unsigned grid;
    int channel = rng.below(env.num_channels);
    int restart_index = Length - 3 - rng.below(3);
    int slot = 100 + rng.below(20);
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 256);
    env.load_code(9, code);
    random_code(overlay, Length);
    env.load_secondary(slot, overlay);
    grid   = env.fe.core_time + 3000;
    signal = sync_signal(code, overlay, grid, (restart_index - 5 + 10 * Length) % Length, 55.0);
    env.fe.signals.push_back(signal);
    env.track(channel, DescFixed, signal, 9, 3, 5, 1, 120, 0, 8, start);
    while (env.fe.core_time < grid + 4 * Period + 600) @(posedge env.fe_vif.clk);
    sync(channel, slot, Length, 1, 20, 100, 0, 8, ACK_OK, ack, "SYNC E5aQ K 1 then tcoh 20");
    wait_swaps(channel, 1, clocks_for(2, Period));
    wait_swaps(channel, 2, clocks_for(2 * Length + 4, Period));
    wait_sync_record(channel, 400_000);
    wait_wiped_dumps(channel, 1, clocks_for(20 + 2, Period));
    check_sync_truth(channel, signal, Length, 1, 0, 1, 20, Period);
    env.note_settings(channel, 3, 5, 20);
    env.check_lock(channel, 1, "E5aQ after the wipe");
  endtask
endclass

// The review case: a RECFG at the secondary epoch right behind a SYNC is rejected, and a
// bandwidth RECFG at a code epoch during the job is taken without disturbing it
class ppy_tb_test_sync_dr4 extends ppy_tb_test_sync;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  localparam int Period = 1024;
  localparam int Length = 20;

  virtual function longint unsigned cycle_budget();
    return 8_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit overlay[];
    bit [31:0] args[6];
    bit [511:0] ack;
    ppy_tb_signal signal;
    longint unsigned start;
    longint unsigned grid;
    int ids[2];
    int channel = rng.below(env.num_channels);
    int restart_index = Length - 4 - rng.below(3);
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 256);
    env.load_code(9, code);
    random_code(overlay, Length);
    env.load_secondary(60, overlay);
    grid   = env.fe.core_time + 3000;
    signal = sync_signal(code, overlay, grid, (restart_index - 5 + 10 * Length) % Length, 55.0);
    env.fe.signals.push_back(signal);
    env.track(channel, DescFixed, signal, 9, 2, 4, 1, 120, 0, 8, start);
    while (env.fe.core_time < grid + 4 * Period + 600) @(posedge env.fe_vif.clk);

    // sync ch len=20 k=1 then tcoh=20, and at once recfg ch at=sec_epoch tcoh=100
    sync_args(args, channel, 60, Length, 1, 20, 100, 0, 8);
    env.push(OP_SYNC, args, ids[0]);
    args = '{default: 0};
    args[0] = {23'd0, 1'b1, 2'd0, 6'(channel)};
    args[1] = {3'd0, 5'd4, 3'd0, 5'd2, 16'd0};
    args[5] = common_word5(100, 40, 0, 8);
    env.push(OP_RECFG, args, ids[1]);
    env.wait_ack(ids[0], ack);
    if (ack != '0 && env.ack_status(ack) != ACK_OK)
      $error("SYNC: status %s", status_name(env.ack_status(ack)));
    env.wait_ack(ids[1], ack);
    if (ack != '0 && env.ack_status(ack) != ACK_SYNC_TCOH)
      $error(
          "RECFG at the secondary epoch behind the SYNC: status %s, SYNC_TCOH expected",
          status_name(
              env.ack_status(ack)
          )
      );

    // A bandwidth change at a code epoch while the job counts prompts
    wait_swaps(channel, 1, clocks_for(2, Period));
    wait_dumps(channel, env.dumps[channel].size() + 3, clocks_for(4, Period));
    recfg(channel, 0, 2, 4, 1, 90, 0, 6, ACK_OK, ack, "bandwidth RECFG during the sync");
    wait_swaps(channel, 2, clocks_for(3, Period));
    if (env.swaps.exists(channel) && env.swaps[channel].size() >= 2) begin
      bit [511:0] swap = env.swaps[channel][1];
      if ((record_beat(swap, 2) & 64'h1f) != 64'h1)
          $error("channel %0d: SWAP of the bandwidth RECFG names version %0d condition %0d, 1 and \
0 expected", channel, record_beat(swap, 2) & 64'hf, (record_beat(swap, 2) >> 4) & 1);
    end

    // The job still ends and the wipe follows
    wait_swaps(channel, 3, clocks_for(2 * Length + 4, Period));
    wait_sync_record(channel, 400_000);
    wait_wiped_dumps(channel, 2, clocks_for(2 * 20 + 2, Period));
    check_sync_truth(channel, signal, Length, 1, 0, 2, 20, Period);
  endtask
endclass

// The review case for orphaned jobs: STOP in the middle of a long job frees the spare regions
// for a new long SYNC, and a TRK once the job's last prompt is out drops its result. The long
// code is the shortest one that takes the spare regions, and it spans two secondary slots.
class ppy_tb_test_sync_dr8 extends ppy_tb_test_sync;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  localparam int Period = 1024;
  localparam int Long = 129;

  virtual function longint unsigned cycle_budget();
    return 8_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit overlay[];
    bit [511:0] ack;
    ppy_tb_signal signals[2];
    longint unsigned start;
    longint unsigned grid;
    longint unsigned last_prompt;
    int channels[2];
    int swaps_before;
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 256);
    env.load_code(12, code);
    random_code(overlay, Long);
    env.load_secondary(200, overlay);
    channels[0] = rng.below(env.num_channels);
    channels[1] = (channels[0] + 1 + rng.below(env.num_channels - 1)) % env.num_channels;
    grid = env.fe.core_time + 3000;
    foreach (signals[k]) begin
      signals[k] = sync_signal(code, overlay, grid + 64'(300 * k), rng.below(Long), 60.0);
      env.fe.signals.push_back(signals[k]);
      env.track(channels[k], DescFixed, signals[k], 12, 2, 4, 1, 120, 0, 8, start);
    end
    foreach (channels[k]) wait_dumps(channels[k], 4, clocks_for(8, Period));

    // One long job at a time
    sync(channels[0], 200, Long, 1, 20, 100, 0, 8, ACK_OK, ack, "long SYNC on the first channel");
    sync(channels[1], 200, Long, 1, 20, 100, 0, 8, ACK_BUSY, ack,
         "long SYNC on the second channel while the first one's job runs");
    wait_swaps(channels[0], 1, clocks_for(4, Period));
    wait_dumps(channels[0], env.dumps[channels[0]].size() + 20, clocks_for(24, Period));

    // STOP in the middle of the job, then the other channel gets the spare regions
    begin
      bit [31:0] args[6];
      args = '{default: 0};
      args[0] = 32'(channels[0]);
      env.command(OP_STOP, args, ACK_OK, ack, "STOP in the middle of a long job");
    end
    sync(channels[1], 200, Long, 1, 20, 100, 0, 8, ACK_OK, ack,
         "long SYNC on the second channel after the STOP");
    wait_swaps(channels[1], 1, clocks_for(4, Period));
    if (!env.swaps.exists(channels[1])) return;

    // TRK once the job's last prompt has left the correlator
    last_prompt = record_time(env.swaps[channels[1]][0]) + 64'(Long * Period);
    while (env.fe.core_time < last_prompt + 1100) @(posedge env.fe_vif.clk);
    swaps_before = env.swaps[channels[1]].size();
    env.track(channels[1], DescFixed, signals[1], 12, 2, 4, 1, 120, 0, 8, start);
    env.wait_samples(40 * Period);
    if (env.swaps[channels[1]].size() != swaps_before)
      $error(
          "channel %0d: a SWAP after the TRK that should have dropped the sync result", channels[1]
      );
    foreach (env.dumps[channels[1]][n])
      if (flag(env.dumps[channels[1]][n], FLAG_WIPED))
        $error(
            "channel %0d: dump at %0d is wiped, the result belonged to the old task",
            channels[1],
            record_time(
                env.dumps[channels[1]][n]
            )
        );
    $display("channel %0d: job ended at %0d, %0d SYNC records", channels[1], last_prompt,
             env.syncs.exists(channels[1]) ? env.syncs[channels[1]].size() : 0);

    // The re-tasked channel tracks and takes a new SYNC
    sync(channels[1], 200, 20, 1, 20, 100, 0, 8, ACK_OK, ack, "SYNC on the re-tasked channel");
  endtask
endclass

// L1C pilots with the 1,800-bit secondary: the restart at the first epoch, the spare regions
// held by one long job, and released by its STOP. The TMBOC primary is 1,023 chips (1 ms), a
// multiple of the 33-chip mask like the real 10,230 chips that tb-l1c_tmboc and
// tb-l1c_latch_straddle track. The second pilot's epochs fall half a period after the first's,
// so the STOP and the second SYNC fit in between.
class ppy_tb_test_sync_l1c extends ppy_tb_test_sync;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  localparam int Period = 40_920;
  localparam int Long = 1800;

  virtual function longint unsigned cycle_budget();
    return 9_000_000;
  endfunction

  task automatic body();
    bit codes[2][];
    bit overlay[];
    bit [31:0] args[6];
    bit [511:0] ack;
    ppy_tb_signal signals[2];
    longint unsigned start;
    longint unsigned epoch;
    int channels[2];
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(overlay, Long);
    env.load_secondary(300, overlay);
    channels[0] = rng.below(env.num_channels);
    channels[1] = (channels[0] + 1 + rng.below(env.num_channels - 1)) % env.num_channels;
    epoch = env.fe.core_time + 8000;
    foreach (codes[k]) begin
      random_code(codes[k], 1023);
      env.load_code(20 + 6 * k, codes[k]);
      signals[k] = make_signal(
          codes[k],
          MOD_TMBOC,
          L1ChipRate,
          L1Carrier,
          3.1e6,
          real'(rng.range(
              -3000, 3000
          )),
          55.0,
          epoch + 64'(Period / 2 * k)
      );
      signals[k].secondary = overlay;
      signals[k].secondary_offset = rng.below(Long);
      env.fe.signals.push_back(signals[k]);
      env.track(channels[k], DescL1c, signals[k], 20 + 6 * k, 2, 4, 1, 80, 0, 4, start);
    end

    // Right after TRK, so the restart takes the channel's first epoch
    sync(channels[0], 300, Long, 1, 2, 80, 0, 4, ACK_OK, ack, "L1C SYNC of 1,800 bits");
    sync(channels[1], 300, Long, 1, 2, 80, 0, 4, ACK_BUSY, ack,
         "second L1C SYNC of 1,800 bits while the first job holds the spare regions");
    wait_swaps(channels[0], 1, 400_000);
    if (env.swaps.exists(channels[0])) begin
      longint unsigned t = record_time(env.swaps[channels[0]][0]);
      if (t + 2 < epoch || t > epoch + 2)
        $error("channel %0d: restart at %0d, the first epoch is at %0d", channels[0], t, epoch);
      if (env.dumps.exists(channels[0]) && env.dumps[channels[0]].size() > 0)
        $error("channel %0d: a dump before the first epoch", channels[0]);
    end

    // One prompt of the job, then STOP frees the spare regions for the other channel
    wait_dumps(channels[0], 1, clocks_for(1, Period));
    args = '{default: 0};
    args[0] = 32'(channels[0]);
    env.command(OP_STOP, args, ACK_OK, ack, "STOP of the L1C job");
    sync(channels[1], 300, Long, 1, 2, 80, 0, 4, ACK_OK, ack, "L1C SYNC after the STOP");
    wait_swaps(channels[1], 1, clocks_for(1, Period));
  endtask
endclass

// Every SYNC status of the specification, and the order of the checks
class ppy_tb_test_sync_checks extends ppy_tb_test_sync;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 4_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit overlay[];
    bit [31:0] args[6];
    bit [511:0] ack;
    ppy_tb_signal signals[2];
    longint unsigned start;
    int id;
    int n = env.num_channels;
    int tracking = rng.below(n);
    int longer = (tracking + 1) % n;
    int idle = (tracking + 2) % n;
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 10230);
    env.load_code(0, code);
    random_code(overlay, 20);
    env.load_secondary(40, overlay);

    // One channel at one period a dump, one at two
    foreach (signals[k]) begin
      signals[k] = make_signal(
          code,
          MOD_BPSK,
          L5ChipRate,
          L5Carrier,
          1.5e6,
          real'(rng.range(
              -3000, 3000
          )),
          50.0,
          env.fe.core_time + 5000 + 64'(9000 * k)
      );
      env.fe.signals.push_back(signals[k]);
    end
    env.track(tracking, DescL5, signals[0], 0, 2, 4, 1, 120, 40, 8, start);
    env.track(longer, DescL5, signals[1], 0, 2, 4, 2, 120, 40, 8, start);

    // One failing check at a time
    sync(n, 40, 20, 2, 20, 80, 0, 8, ACK_BAD_CHANNEL, ack, "SYNC channel NUM_CHANNELS");
    sync(idle, 40, 20, 2, 20, 80, 0, 8, ACK_BAD_STATE, ack, "SYNC on an idle channel");
    sync(longer, 40, 20, 2, 20, 80, 0, 8, ACK_SYNC_TCOH, ack, "SYNC at two periods a dump");
    sync(tracking, 40, 1, 2, 20, 80, 0, 8, ACK_BAD_CODE, ack, "SYNC length 1");
    sync(tracking, 40, 1801, 2, 20, 80, 0, 8, ACK_BAD_CODE, ack, "SYNC length 1,801");
    sync(tracking, 767, 129, 1, 20, 80, 0, 8, ACK_BAD_CODE, ack, "SYNC code past the table end");
    sync(tracking, 40, 20, 0, 20, 80, 0, 8, ACK_BAD_CODE, ack, "SYNC K 0");
    sync(tracking, 40, 20, 2, 0, 80, 0, 8, ACK_BAD_TCOH, ack, "SYNC follow-on tcoh 0");
    sync(tracking, 40, 20, 2, 101, 8, 0, 8, ACK_BAD_TCOH, ack,
         "SYNC follow-on tcoh_samples 4,132,920");
    sync(tracking, 40, 20, 2, 20, 201, 0, 8, ACK_BAD_BANDWIDTH, ack,
         "SYNC follow-on PLL bandwidth above the limit");
    sync(tracking, 40, 20, 2, 20, 80, 0, 201, ACK_BAD_BANDWIDTH, ack,
         "SYNC follow-on DLL bandwidth above the limit");

    // Two failing checks: the earlier one wins
    sync(n, 40, 1, 0, 0, 80, 0, 8, ACK_BAD_CHANNEL, ack, "SYNC bad channel and code");
    sync(idle, 40, 1, 0, 0, 80, 0, 8, ACK_BAD_STATE, ack, "SYNC idle channel and bad code");
    sync(longer, 40, 1, 0, 0, 80, 0, 8, ACK_SYNC_TCOH, ack, "SYNC bad active tcoh and code");
    sync(tracking, 40, 1801, 0, 0, 80, 0, 8, ACK_BAD_CODE, ack, "SYNC bad length, K and tcoh");
    sync(tracking, 40, 20, 0, 0, 80, 0, 8, ACK_BAD_CODE, ack, "SYNC bad K and tcoh");
    sync(tracking, 40, 20, 2, 101, 255, 0, 8, ACK_BAD_TCOH, ack, "SYNC bad tcoh and bandwidth");

    // A pending RECFG shadow is not replaced by a SYNC
    wait_dumps(tracking, 1, 2_000_000);
    wait_dumps(tracking, env.dumps[tracking].size() + 1, 500_000);
    recfg(tracking, 0, 2, 4, 1, 100, 40, 8, ACK_OK, ack, "RECFG before the SYNC");
    sync(tracking, 40, 20, 2, 20, 80, 0, 8, ACK_BUSY, ack, "SYNC with a RECFG shadow pending");
    wait_swaps(tracking, 1, 500_000);

    // Accepted, then a second SYNC on the syncing channel
    sync(tracking, 40, 20, 2, 20, 80, 0, 8, ACK_OK, ack, "SYNC");
    sync(tracking, 40, 20, 2, 20, 80, 0, 8, ACK_BAD_STATE, ack, "SYNC on a syncing channel");
    wait_swaps(tracking, 2, 500_000);
    wait_dumps(tracking, env.dumps[tracking].size() + 2, 1_000_000);
  endtask
endclass

// Pilots at their real primary length of 10,230 chips (1 ms, 40,920 samples a period): SYNC with
// K = 1, 20 periods a dump from the wipe, then a RECFG to 100 periods a dump. The L5Q-like code
// takes the RECFG at the secondary epoch. The E5aQ-like code takes it at the next code epoch,
// because its secondary epoch comes only every 100 ms and the wait would add four minutes of
// simulation. These run outside the suite (about 200 ms of signal each).
class ppy_tb_test_sync_real extends ppy_tb_test_sync;
  int length;
  int secondary_slot;
  bit secondary_epoch_recfg;

  localparam int Period = 40_920;

  function new(ppy_tb_env test_env, int secondary_length, int slot, bit at_secondary_epoch);
    super.new(test_env);
    length = secondary_length;
    secondary_slot = slot;
    secondary_epoch_recfg = at_secondary_epoch;
  endfunction

  virtual function longint unsigned cycle_budget();
    return longint'(length + 150) * Period * 10 + 10_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit overlay[];
    bit [511:0] ack;
    ppy_tb_signal signal;
    longint unsigned start;
    longint unsigned grid;
    int channel = rng.below(env.num_channels);
    int restart_index = length - 3 - rng.below(3);
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 10230);
    env.load_code(8, code);
    random_code(overlay, length);
    env.load_secondary(secondary_slot, overlay);

    // SYNC goes in 600 samples after epoch 4, so the restart takes epoch 5, placed three to
    // five periods short of a secondary epoch to keep the wait for the wipe short
    grid   = env.fe.core_time + 3000;
    signal = sync_signal(code, overlay, grid, (restart_index - 5 + 10 * length) % length, 55.0);
    env.fe.signals.push_back(signal);
    env.track(channel, DescFixed, signal, 8, 2, 4, 1, 120, 0, 8, start);
    while (env.fe.core_time < grid + 4 * Period + 600) @(posedge env.fe_vif.clk);
    sync(channel, secondary_slot, length, 1, 20, 100, 0, 8, ACK_OK, ack,
         $sformatf("SYNC of %0d bits, K 1, then tcoh 20", length));
    wait_swaps(channel, 1, clocks_for(2, Period));
    wait_sync_record(channel, clocks_for(length + 2, Period));
    wait_swaps(channel, 2, clocks_for(8, Period));
    wait_wiped_dumps(channel, 1, clocks_for(20 + 2, Period));
    check_sync_truth(channel, signal, length, 1, 0, 1, 20, Period);
    env.note_settings(channel, 2, 4, 20);
    env.check_lock(channel, 1, $sformatf("%0d-bit pilot at 20 ms", length));

    // 100 periods a dump
    recfg(channel, secondary_epoch_recfg, 2, 4, 100, 40, 0, 8, ACK_OK, ack,
          "RECFG to tcoh 100 with the code wiped");
    wait_swaps(channel, 3, clocks_for(secondary_epoch_recfg ? length + 1 : 2, Period));
    if (env.swaps.exists(channel) && env.swaps[channel].size() >= 3) begin
      bit [511:0] swap = env.swaps[channel][2];
      longint unsigned swap_time = record_time(swap);
      longint unsigned limit = env.cycle + clocks_for(101, Period);
      if (secondary_epoch_recfg && index_at(signal, swap) != 0)
        $error("channel %0d: RECFG swap at %0d, where the generator's secondary index is %0d",
               channel, swap_time, index_at(signal, swap));
      while (env.cycle < limit && last_dump_time(channel) <= swap_time) @(posedge env.core_vif.clk);
      if (last_dump_time(channel) <= swap_time)
        $error("channel %0d: no dump after the swap to 100 periods at %0d", channel, swap_time);
      else begin
        bit [511:0] d = env.dumps[channel][$];
        if (record_time(d) != swap_time + 100 * Period)
          $error("channel %0d: 100-period dump at %0d, expected %0d", channel, record_time(d),
                 swap_time + 100 * Period);
        if (!flag(d, FLAG_WIPED)) $error("channel %0d: 100-period dump is not wiped", channel);
        env.note_settings(channel, 2, 4, 100);
        env.check_lock(channel, 1, $sformatf("%0d-bit pilot at 100 ms", length));
      end
    end
  endtask
endclass

// L1C pilot at its real length (10 ms periods) with the 1,800-bit secondary and K = 1 at high
// C/N0, run to the wipe. While the job holds the spare regions, a long SYNC on a second channel
// is rejected as BUSY at the start and again every 100 periods, and a short SYNC there is taken.
// After the result a long SYNC is taken again. The job alone is 18 s of signal, far beyond the
// suite and beyond a working day of simulation, so this test has its own target.
class ppy_tb_test_sync_l1c_full extends ppy_tb_test_sync;
  localparam int Period = 409_200;
  localparam int Long = 1800;

  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return longint'(Long + 20) * Period * 10 + 10_000_000;
  endfunction

  task automatic body();
    bit codes[2][];
    bit overlay[];
    bit short_overlay[];
    bit [31:0] args[6];
    bit [511:0] ack;
    ppy_tb_signal signals[2];
    longint unsigned start;
    longint unsigned epoch;
    longint unsigned restart;
    int channels[2];
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(overlay, Long);
    env.load_secondary(300, overlay);
    random_code(short_overlay, 20);
    env.load_secondary(40, short_overlay);
    channels[0] = rng.below(env.num_channels);
    channels[1] = (channels[0] + 1 + rng.below(env.num_channels - 1)) % env.num_channels;
    epoch = env.fe.core_time + 8000;
    foreach (codes[k]) begin
      random_code(codes[k], 10230);
      env.load_code(20 + 6 * k, codes[k]);
      signals[k] = make_signal(codes[k], MOD_TMBOC, L1ChipRate, L1Carrier, 3.1e6,
                               real'(rng.range(-3000, 3000)), 60.0, epoch + 64'(150_000 * k));
      signals[k].secondary = k == 0 ? overlay : short_overlay;
      signals[k].secondary_offset = rng.below(signals[k].secondary.size());
      env.fe.signals.push_back(signals[k]);
      env.track(channels[k], DescL1c, signals[k], 20 + 6 * k, 2, 4, 1, 80, 0, 4, start);
    end
    wait_dumps(channels[0], 2, clocks_for(3, Period));

    sync(channels[0], 300, Long, 1, 2, 80, 0, 4, ACK_OK, ack, "L1C SYNC of 1,800 bits, K 1");
    sync(channels[1], 300, Long, 1, 2, 80, 0, 4, ACK_BUSY, ack,
         "second L1C SYNC of 1,800 bits while the first one runs");
    wait_swaps(channels[0], 1, clocks_for(2, Period));
    if (!env.swaps.exists(channels[0])) return;
    restart = record_time(env.swaps[channels[0]][0]);

    // The spare regions stay held through the job; a short job does not need them
    sync(channels[1], 40, 20, 1, 2, 80, 0, 4, ACK_OK, ack, "short SYNC beside the long job");
    for (int n = 100; n < Long; n += 100) begin
      while (env.fe.core_time < restart + longint'(n) * Period) @(posedge env.fe_vif.clk);
      if (env.syncs.exists(channels[0])) break;
      args = '{default: 0};
      args[0] = 32'(channels[1]);
      env.command(OP_STOP, args, ACK_OK, ack, "STOP of the second channel");
      env.track(channels[1], DescL1c, signals[1], 26, 2, 4, 1, 80, 0, 4, start);
      wait_dumps(channels[1], env.dumps[channels[1]].size() + 1, clocks_for(3, Period));
      sync(channels[1], 300, Long, 1, 2, 80, 0, 4, ACK_BUSY, ack,
           $sformatf("long SYNC %0d periods into the long job", n));
    end

    // Result, wipe and the first wiped dump
    wait_sync_record(channels[0], clocks_for(Long + 2, Period));
    wait_swaps(channels[0], 2, clocks_for(Long + 2, Period));
    wait_wiped_dumps(channels[0], 1, clocks_for(4, Period));
    check_sync_truth(channels[0], signals[0], Long, 1, 0, 1, 2, Period);

    // The spare regions are free again
    args = '{default: 0};
    args[0] = 32'(channels[1]);
    env.command(OP_STOP, args, ACK_OK, ack, "STOP of the second channel");
    env.track(channels[1], DescL1c, signals[1], 26, 2, 4, 1, 80, 0, 4, start);
    wait_dumps(channels[1], env.dumps[channels[1]].size() + 1, clocks_for(3, Period));
    sync(channels[1], 300, Long, 1, 2, 80, 0, 4, ACK_OK, ack, "long SYNC after the result");
  endtask
endclass

// Tied peaks at delays 0 and Ns - 1. The local code is ten zeros and ten ones from a drawn
// rotation t, and the transmitted bits follow it except at t, where they repeat bit t - 1, so
// R(0) and R(Ns - 1) both match 18 of 20 bits. Without noise, on a balanced 256-chip code with
// zero IF and Doppler and all loop bandwidths 0, every prompt is exactly +P or -P, so the tie
// is exact and the pick must keep delay 0 with the second peak equal to the peak.
class ppy_tb_test_sync_tie extends ppy_tb_test_sync;
  localparam int Period = 1024;
  localparam int Length = 20;
  localparam int DescZeroIf = 6;
  localparam int Level = 5;

  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 2_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit local_code[];
    bit sent[];
    bit [511:0] ack;
    bit [511:0] result;
    ppy_tb_signal signal;
    longint unsigned start;
    longint unsigned grid;
    longint unsigned restart_block;
    int ones[$];
    int channel = rng.below(env.num_channels);
    int turn = rng.below(Length);
    longint expected_peak;
    setup_bands();
    env.set_descriptor(DescZeroIf, 4, MOD_BPSK, 0, L5ChipRate, 0.0, 0.0);
    env.set_ctrl(0, 1);

    // Balanced primary, so the constant Q level adds nothing to the prompt
    code = new[256];
    for (int k = 0; k < 256; k++) ones.push_back(k);
    ones.shuffle();
    for (int k = 0; k < 128; k++) code[ones[k]] = 1;
    env.load_code(9, code);

    local_code = new[Length];
    sent = new[Length];
    foreach (local_code[j]) local_code[j] = ((j - turn + Length) % Length) < Length / 2;
    foreach (sent[j]) sent[j] = local_code[j];
    sent[turn] = local_code[(turn + Length - 1) % Length];
    env.load_secondary(60, local_code);

    // Epochs in the middle of every block
    env.fe.noise_sigma = 0.0;
    grid = 1024 * (env.fe.core_time / 1024 + 2) + 512;
    signal = make_signal(code, MOD_BPSK, L5ChipRate, 0.0, 0.0, 0.0, 50.0, grid);
    signal.amplitude = real'(Level);
    signal.phase_at_zero = 0.0;
    signal.chips_at_zero += 0.125;
    signal.secondary = sent;
    env.fe.signals.push_back(signal);
    while (env.fe.core_time < grid + 200) @(posedge env.fe_vif.clk);
    env.track(channel, DescZeroIf, signal, 9, 2, 4, 1, 0, 0, 0, start);

    // The restart comes at the epoch of the block in which the SYNC is pushed, so the
    // secondary index there is made 0 before that block starts
    restart_block = env.fe.core_time / 1024 + 3;
    if (restart_block < start + 2) restart_block = start + 2;
    signal.secondary_offset = 0;
    signal.secondary_offset = (Length - signal.secondary_index_at_epoch(
        env.fe.time_of(1024 * restart_block + 512))) % Length;
    while (env.fe.core_time < 1024 * restart_block + 100) @(posedge env.fe_vif.clk);
    sync(channel, 60, Length, 1, 2, 0, 0, 0, ACK_OK, ack, "SYNC of the tied code");

    wait_swaps(channel, 1, clocks_for(3, Period));
    if (env.swaps.exists(channel) && env.swaps[channel].size() > 0 &&
        index_at(signal, env.swaps[channel][0]) != 0)
      $error("channel %0d: restart at %0d, where the generator's index is %0d, not the 0 the \
stimulus was built for", channel, record_time(env.swaps[channel][0]),
             index_at(signal, env.swaps[channel][0]));
    wait_sync_record(channel, clocks_for(Length + 4, Period));
    if (!env.syncs.exists(channel)) return;
    result = env.syncs[channel][$];

    // Each prompt is 16 x Level x 1,024, and 18 of 20 bits match at both delays
    expected_peak = 18 * ((16 * Level * Period) >>> 8);
    if ((record_beat(result, 2) & 64'h7ff) != 0 || ((record_beat(result, 2) >> 16) & 1) != 0)
      $error("channel %0d: tied SYNC gives delay %0d polarity %0d, delay 0 polarity 0 expected",
             channel, record_beat(result, 2) & 64'h7ff, (record_beat(result, 2) >> 16) & 1);
    if ((record_beat(result, 3) & 64'hffff_ffff) != 64'(expected_peak) ||
        (record_beat(result, 4) & 64'hffff_ffff) != 64'(expected_peak))
      $error("channel %0d: tied SYNC gives peak %0d second %0d, both %0d expected", channel,
             record_beat(result, 3) & 64'hffff_ffff, record_beat(result, 4) & 64'hffff_ffff,
             expected_peak);

    wait_wiped_dumps(channel, 2, clocks_for(2 * Length + 8, Period));
    check_sync_truth(channel, signal, Length, 1, 0, 1, 2, Period);
  endtask
endclass

// Returns the sync test of that name that the package does not list, or null
function automatic ppy_tb_test make_sync_test(string name, ppy_tb_env env);
  ppy_tb_test_sync_real sync_real;
  ppy_tb_test_sync_l1c_full sync_l1c_full;
  ppy_tb_test_sync_tie sync_tie;
  case (name)
    "sync_tie": begin
      sync_tie = new(env);
      return sync_tie;
    end
    "sync_l5q_real": begin
      sync_real = new(env, 20, 40, 1);
      return sync_real;
    end
    "sync_e5aq_real": begin
      sync_real = new(env, 100, 100, 0);
      return sync_real;
    end
    "sync_l1c_full": begin
      sync_l1c_full = new(env);
      return sync_l1c_full;
    end
    default: return null;
  endcase
endfunction
