// Top-level loop tests

// Carrier phase across tcoh 1 -> 20 -> 100 code periods with the PLL bandwidth halved at the
// second change, on a noise-free signal at 1 g (38 Hz/s on L5). A 1,023-chip code at the L5 chip
// rate keeps a period at 0.1 ms, so the three intervals are 0.1, 2 and 10 ms and the test fits a
// CI run; the bandwidths are three times the 10 and 5 Hz of the requirements' example so that the
// loop moves within the run. Channel A takes both changes, channel B only the first and channel
// C none, so B is the run without the second change and C the run without the first.
//
// The signal's carrier phase is set to the NCO's phase at the start block, so no phase pull-in
// is left and the only error is the loop's lag behind the Doppler rate. Every UPDATE of A in the
// new generation after a change is compared with the phase error of the run without the change
// over the same samples (the mean of that run's updates weighted by their overlap with A's
// interval). The two may differ by the transients that Interval changes gives for a tcoh change
// and for a cut interval, with 5% on top, plus one discriminator LSB for each side's rounding.
// Those transients hold for a loop that has taken up the Doppler rate, which the loop here has
// not within the run, so its word still lags the signal's frequency at the middle of the
// interval it governs. Over an interval of T seconds a lag of f Hz moves A's mean phase by
// f T / 2 cycles, while the run without the change corrects as it goes and its own mean moves
// by at most the spread of its updates over the interval. We add both terms, the lag taken from
// the generator's frequency and the word in A's dump.
class ppy_tb_test_loop_continuity extends ppy_tb_test;
  localparam int CodeLength = 1023;
  localparam int Period = 4092;
  localparam int PllFast = 240;
  localparam int PllSlow = 120;
  localparam int DllBw = 8;
  localparam real RateHzS = 38.0;
  localparam real LsbDegrees = 360.0 / 65536.0;
  localparam longint unsigned FirstChange = 40 * 1024;
  localparam longint unsigned SecondChange = 200 * 1024;
  localparam longint unsigned RunEnd = 720 * 1024;
  localparam longint unsigned FirstWindow = 160 * 1024;
  localparam longint unsigned SecondWindow = 500 * 1024;

  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 10_240 * (RunEnd / 1024 + 200);
  endfunction

  task automatic change(int channel, int tcoh, int pll, string what);
    bit [ 31:0] args[6];
    bit [511:0] ack;
    args = '{default: 0};
    args[0] = 32'(channel);
    args[1] = {3'd0, 5'd4, 3'd0, 5'd2, 16'd0};
    args[5] = common_word5(tcoh, pll, 0, DllBw);
    env.command(OP_RECFG, args, ACK_OK, ack, what);
  endtask

  // Sample times, phase errors in degrees and TRUNCATED flags of a channel's UPDATE records
  function void updates(int channel, ref longint times[$], ref real degrees[$], ref bit cut[$]);
    foreach (env.records[n]) begin
      bit [511:0] record = env.records[n];
      if (record_type(record) == REC_UPDATE && record_channel(record) == channel) begin
        bit [63:0] beat = record_beat(record, 3);
        times.push_back(longint'(record_time(record)));
        degrees.push_back(360.0 * real'($signed(beat[31:0])) / 65536.0);
        cut.push_back(((record_flags(record) >> FLAG_TRUNCATED) & 1) == 1);
      end
    end
  endfunction

  // Phase error of a run over the samples [from, to), from its updates weighted by overlap,
  // and the spread of those updates
  function real mean_over(const ref longint times[$], const ref real degrees[$],
                          input longint from, longint to, output longint covered,
                          output real spread);
    real total = 0.0;
    real low_degrees = 0.0;
    real high_degrees = 0.0;
    covered = 0;
    for (int k = 1; k < times.size(); k++) begin
      longint low = times[k-1] > from ? times[k-1] : from;
      longint high = times[k] < to ? times[k] : to;
      if (high > low) begin
        if (covered == 0 || degrees[k] < low_degrees) low_degrees = degrees[k];
        if (covered == 0 || degrees[k] > high_degrees) high_degrees = degrees[k];
        total += degrees[k] * real'(high - low);
        covered += high - low;
      end
    end
    spread = high_degrees - low_degrees;
    return covered > 0 ? total / real'(covered) : 0.0;
  endfunction

  // Signal frequency at the middle of the interval [from, to) less the carrier word that the
  // channel's dump at to carries, in Hz
  function real frequency_lag(int channel, ppy_tb_signal signal, longint from, longint to);
    real middle = env.fe.time_of(64'((from + to) / 2));
    real signal_hz = signal.if_hz + signal.doppler_hz + signal.doppler_rate_hz_s * middle;
    foreach (env.dumps[channel][n])
    if (longint'(record_time(env.dumps[channel][n])) == to) begin
      bit [63:0] words = record_beat(env.dumps[channel][n], 7);
      return signal_hz - real'($signed(words[31:0])) * SampleRateHz / TwoTo32;
    end
    $error("loop continuity: channel %0d has no dump at %0d", channel, to);
    return 0.0;
  endfunction

  // Whether the run without the second change has an UPDATE at or after A's first dump of
  // 100 periods, the last one that the second change compares
  function bit second_change_covered(int channel, int reference);
    longint unsigned closing = 0;
    if (!env.swaps.exists(channel) || env.swaps[channel].size() < 2) return 0;
    foreach (env.dumps[channel][n])
    if (record_time(env.dumps[channel][n]) > record_time(env.swaps[channel][1])) begin
      closing = record_time(env.dumps[channel][n]);
      break;
    end
    if (closing == 0) return 0;
    foreach (env.records[n])
    if (record_type(env.records[n]) == REC_UPDATE && record_channel(env.records[n]) == reference &&
        record_time(env.records[n]) >= closing)
      return 1;
    return 0;
  endfunction

  // Mean phase transient of Interval changes in degrees, for a tcoh change and a cut of M
  // samples out of N
  function real transient(real t_old, real t_new, real t_cut, real t_whole);
    real tcoh_term = RateHzS * (t_new * t_new - t_old * t_old) / 12.0;
    real cut_term = RateHzS * t_cut * (t_whole - t_cut) / 2.0;
    if (tcoh_term < 0.0) tcoh_term = -tcoh_term;
    return 360.0 * (tcoh_term + cut_term);
  endfunction

  task automatic body();
    bit code[];
    ppy_tb_signal signal;
    longint unsigned starts[3];
    longint unsigned changes[2];
    longint unsigned windows[2] = '{FirstWindow, SecondWindow};
    int tcohs[3] = '{1, 20, 100};
    int channels[3];
    channels[0] = rng.below(env.num_channels);
    channels[1] = (channels[0] + 1) % env.num_channels;
    channels[2] = (channels[0] + 2) % env.num_channels;

    setup_bands();
    env.set_ctrl(0, 1);
    env.fe.noise_sigma = 0.0;
    random_code(code, CodeLength);
    env.load_code(0, code);
    signal = make_signal(code, MOD_BPSK, L5ChipRate, L5Carrier, 1.5e6, 1500.0, 50.0,
                         env.fe.core_time + 3000);
    signal.amplitude = 5.0;
    signal.chips_at_zero += 0.125;
    signal.doppler_rate_hz_s = RateHzS;
    env.fe.signals.push_back(signal);

    foreach (channels[k])
      env.track(channels[k], DescL5, signal, 0, 2, 4, 1, PllFast, 0, DllBw, starts[k]);
    if (starts[0] != starts[1] || starts[0] != starts[2]) begin
      $error("loop continuity: start blocks %0d %0d %0d differ, so the runs cannot be compared",
             starts[0], starts[1], starts[2]);
      return;
    end

    // Carrier phase zero at the first sample of the start block, where the NCO starts at zero
    if (env.fe.generator_time > 1024 * starts[0] + 64'(env.fe.generator_offset)) begin
      $error("loop continuity: the start block %0d was generated before its TRK was answered",
             starts[0]);
      return;
    end
    begin
      real cycles = signal.carrier_cycles(env.fe.time_of(1024 * starts[0]));
      signal.phase_at_zero -= cycles - $floor(cycles);
    end

    // tcoh 1 -> 20 on A and B, then 20 -> 100 with the PLL halved on A
    while (env.fe.core_time < 1024 * starts[0] + FirstChange) @(posedge env.fe_vif.clk);
    changes[0] = env.fe.core_time;
    change(channels[0], 20, PllFast, "RECFG A to tcoh 20");
    change(channels[1], 20, PllFast, "RECFG B to tcoh 20");
    while (env.fe.core_time < 1024 * starts[0] + SecondChange) @(posedge env.fe_vif.clk);
    changes[1] = env.fe.core_time;
    change(channels[0], 100, PllSlow, "RECFG A to tcoh 100 and half the PLL bandwidth");

    // Run until the last compared update has its reference, at most to RunEnd
    while (env.fe.core_time < 1024 * starts[0] + RunEnd &&
           !second_change_covered(channels[0], channels[1]))
      env.wait_samples(1024);
    env.drain();

    for (int c = 0; c < 2; c++) begin
      longint seen_times[$], reference_times[$];
      real seen[$], reference[$];
      bit seen_cut[$], reference_cut[$];
      int compared = 0;
      real largest = 0.0;
      real first_error = 0.0;
      real first_margin = 0.0;
      real t_old = real'(tcohs[c] * Period) / SampleRateHz;
      real t_new = real'(tcohs[c+1] * Period) / SampleRateHz;
      real t_cut = 0.0;
      longint swap_time;
      if (!env.swaps.exists(channels[0]) || env.swaps[channels[0]].size() != 2) begin
        $error("loop continuity: channel A has no SWAP record for change %0d", c + 1);
        continue;
      end
      swap_time = longint'(record_time(env.swaps[channels[0]][c]));
      updates(channels[0], seen_times, seen, seen_cut);
      updates(c == 0 ? channels[2] : channels[1], reference_times, reference, reference_cut);
      for (int k = 1; k < seen_times.size(); k++) begin
        longint covered;
        real expected;
        real margin;
        real deviation;
        real lag_hz;
        real spread;
        real interval = real'(seen_times[k] - seen_times[k-1]) / SampleRateHz;

        // The dump at the swap closes the old generation and sets the cut transient
        if (seen_times[k] == swap_time && seen_cut[k])
          t_cut = real'(seen_times[k] - seen_times[k-1]) / SampleRateHz;
        if (seen_times[k-1] < swap_time || seen_times[k] > longint'(changes[c] + windows[c]))
          continue;

        expected = mean_over(reference_times, reference, seen_times[k-1], seen_times[k], covered,
                             spread);
        if (covered < seen_times[k] - seen_times[k-1]) continue;
        lag_hz = frequency_lag(channels[0], signal, seen_times[k-1], seen_times[k]);
        margin = 1.05 * transient(t_old, t_new, t_cut, t_old) +
            360.0 * (lag_hz < 0.0 ? -lag_hz : lag_hz) * interval / 2.0 + spread +
            2.0 * LsbDegrees;
        deviation = seen[k] - expected;
        if (compared == 0) begin
          first_error  = deviation;
          first_margin = margin;
        end
        if ((deviation < 0.0 ? -deviation : deviation) > largest)
          largest = deviation < 0.0 ? -deviation : deviation;
        $display("loop continuity: change %0d, update at %0d: %.4f deg, %.4f deg without the \
change (spread %.4f deg), word %.4f Hz off, margin %.4f deg", c + 1, seen_times[k], seen[k],
                 expected, spread, lag_hz, margin);
        if (deviation > margin || deviation < -margin)
          $error("loop continuity: change %0d, update at %0d has phase error %.4f deg, %.4f deg \
without the change, more than %.4f deg apart", c + 1, seen_times[k], seen[k], expected, margin);
        compared++;
      end
      if (compared < 1)
        $error("loop continuity: change %0d has no update to compare within its window", c + 1);
      else
        $display("loop continuity: change %0d at sample %0d, %0d updates compared, largest \
deviation %.4f deg; a phase step of more than %.4f deg at the swap is caught", c + 1,
                 swap_time, compared, largest, first_margin + (first_error < 0.0 ?
                 -first_error : first_error));
    end
  endtask
endclass

// Early spacing against the BOC(1,1) main lobe on the E1 descriptor at 40 samples a chip. TRK
// and RECFG with 3 d1 at or above the samples per chip are rejected with BAD_SPACING, before the
// tcoh check, on BOC(1,1) and TMBOC descriptors alike. The channel then tracks at 0.1 chip and is
// moved to 13 samples, the last spacing accepted, where the spacing factor sits on its clamp, and
// the model checks every UPDATE of both spacings bit-exactly. The spacing rules do not depend on
// the code length, so a 1,023-chip code (1 ms periods) stands in for the 4,092 chips of E1C,
// which tb-e1_boc tracks.
class ppy_tb_test_boc_spacing extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 10_000_000;
  endfunction

  task automatic body();
    bit code[];
    bit [31:0] args[6];
    bit [511:0] ack;
    ppy_tb_signal signal;
    longint unsigned start;
    int channel = rng.below(env.num_channels);

    setup_bands();
    env.set_ctrl(1, 1);
    random_code(code, 1023);
    env.load_code(7, code);
    signal = make_signal(code, MOD_BOC11, L1ChipRate, L1Carrier, -2.3e6, -2210.0, 50.0,
                         env.fe.core_time + 6000);
    env.fe.signals.push_back(signal);

    // rejected TRKs start nothing
    env.trk_args(args, channel, DescE1, signal, 7, 14, 14, 1, 80, 0, 8, env.fe.core_time - 1);
    env.command(OP_TRK, args, ACK_BAD_SPACING, ack, "TRK BOC(1,1) with d1 14 of 40");
    env.trk_args(args, channel, DescL1c, signal, 7, 20, 31, 1, 80, 0, 8, env.fe.core_time - 1);
    env.command(OP_TRK, args, ACK_BAD_SPACING, ack, "TRK TMBOC with d1 20 of 40");
    env.trk_args(args, channel, DescE1, signal, 7, 14, 14, 0, 80, 0, 8, env.fe.core_time - 1);
    env.command(OP_TRK, args, ACK_BAD_SPACING, ack, "TRK BOC(1,1) bad spacing and tcoh");
    args = '{default: 0};
    args[0] = 32'(channel);
    env.command(OP_STOP, args, ACK_BAD_STATE, ack, "STOP after the rejected TRKs");

    env.track(channel, DescE1, signal, 7, 4, 8, 1, 80, 0, 8, start);
    wait_dumps(channel, 1, 5_000_000);

    // RECFG past the lobe, then to its last spacing
    args = '{default: 0};
    args[0] = 32'(channel);
    args[1] = {3'd0, 5'd14, 3'd0, 5'd14, 16'd0};
    args[5] = common_word5(1, 80, 0, 8);
    env.command(OP_RECFG, args, ACK_BAD_SPACING, ack, "RECFG BOC(1,1) to d1 14");
    args[5] = common_word5(0, 80, 0, 8);
    env.command(OP_RECFG, args, ACK_BAD_SPACING, ack, "RECFG BOC(1,1) bad spacing and tcoh");
    args[1] = {3'd0, 5'd14, 3'd0, 5'd13, 16'd0};
    args[5] = common_word5(1, 80, 0, 16);
    env.command(OP_RECFG, args, ACK_OK, ack, "RECFG BOC(1,1) to d1 13");
    wait_dumps(channel, env.dumps[channel].size() + 2, 5_500_000);
  endtask
endclass

typedef class ppy_tb_random_coverage;

// Reconfiguration of a wiped pilot that tracks at 20 periods a dump. The primary is the
// one-block code of the sync tests (256 chips at 10.23 Mcps), with a 10-bit overlay so that a
// secondary epoch falls in the middle of every interval. The model checks every dump and every
// UPDATE bit-exactly, the truncated ones with their zero discriminators included, and the test
// checks where each swap lands and how the dumps around it are flagged and spaced.
virtual class ppy_tb_test_wiped_recfg extends ppy_tb_test_sync;
  localparam int Period = 1024;
  localparam int Length = 10;
  localparam int Tcoh = 20;
  localparam int PllBw = 100;
  localparam int DllBw = 8;

  ppy_tb_signal signal;
  int channel;
  longint unsigned wipe_time;
  ppy_tb_random_coverage coverage;

  function new(ppy_tb_env test_env);
    super.new(test_env);
    coverage = new();
  endfunction

  virtual function longint unsigned cycle_budget();
    return 6_000_000;
  endfunction

  // Track, synchronize with K = 2 and wait for the first wiped dump
  task automatic wiped_channel();
    bit code[];
    bit overlay[];
    bit [511:0] ack;
    longint unsigned start;
    longint unsigned grid;
    int restart_index = Length - 3 - rng.below(3);
    channel = rng.below(env.num_channels);
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 256);
    env.load_code(9, code);
    random_code(overlay, Length);
    env.load_secondary(60, overlay);

    // SYNC goes in 600 samples after epoch 6, so the restart takes epoch 7
    grid = env.fe.core_time + 3000;
    signal = sync_signal(code, overlay, grid, (restart_index - 7 + 10 * Length) % Length, 55.0);
    env.fe.signals.push_back(signal);
    env.track(channel, DescFixed, signal, 9, 2, 4, 1, 120, 0, DllBw, start);
    while (env.fe.core_time < grid + 6 * Period + 600) @(posedge env.fe_vif.clk);
    sync(channel, 60, Length, 2, Tcoh, PllBw, 0, DllBw, ACK_OK, ack, "SYNC then tcoh 20");
    wait_swaps(channel, 2, clocks_for(3 * Length + 4, Period));
    wait_wiped_dumps(channel, 1, clocks_for(Tcoh + 2, Period));
    check_sync_truth(channel, signal, Length, 2, 0, 1, Tcoh, Period);
    env.note_settings(channel, 2, 4, Tcoh);
    wipe_time = env.swaps.exists(channel) && env.swaps[channel].size() > 1 ?
        record_time(env.swaps[channel][1]) : 0;
  endtask

  // RECFG pushed at a sample time; returns the SWAP record it led to
  task automatic reconfigure(longint unsigned push_time, bit secondary_epoch, int tcoh, int pll_bw,
                             output bit [511:0] swap, output bit [511:0] ack);
    int swaps_before = env.swaps.exists(channel) ? env.swaps[channel].size() : 0;
    swap = '0;
    while (env.fe.core_time < push_time) @(posedge env.fe_vif.clk);
    recfg(channel, secondary_epoch, 2, 4, tcoh, pll_bw, 0, DllBw, ACK_OK, ack, $sformatf(
          "RECFG to tcoh %0d and PLL %0d at the next %s epoch", tcoh, pll_bw,
          secondary_epoch ? "secondary" : "code"));
    if (ack == '0 || env.ack_status(ack) != ACK_OK) return;
    wait_swaps(channel, swaps_before + 1, clocks_for(Length + 2, Period));
    if (env.swaps.exists(channel) && env.swaps[channel].size() > swaps_before)
      swap = env.swaps[channel][swaps_before];
  endtask

  function int dump_at(longint unsigned t);
    if (env.dumps.exists(channel))
      foreach (env.dumps[channel][n]) if (record_time(env.dumps[channel][n]) == t) return n;
    return -1;
  endfunction

  function int update_at(longint unsigned t);
    foreach (env.records[n])
    if (record_type(env.records[n]) == REC_UPDATE && record_channel(env.records[n]) == channel &&
        record_time(env.records[n]) == t)
      return n;
    return -1;
  endfunction

  // The dump at the swap closes the old generation, truncated when the swap lies inside its
  // interval, and its UPDATE has zero discriminators then. The next interval runs new_tcoh
  // periods from the swap.
  function void check_cut(bit [511:0] swap, int old_tcoh, int new_tcoh, string what);
    longint unsigned t = record_time(swap);
    int at = dump_at(t);
    bit [511:0] closing;
    bit expect_cut;
    longint unsigned opened;
    int update;
    if (swap == '0) begin
      $error("%s: no SWAP record", what);
      return;
    end
    if (at < 1 || at + 1 >= env.dumps[channel].size()) begin
      $error("%s: no dump at the swap epoch %0d, or none around it", what, t);
      return;
    end
    closing = env.dumps[channel][at];
    opened = record_time(env.dumps[channel][at-1]);
    expect_cut = t - opened < 64'(old_tcoh * Period) - 4;
    if (flag(closing, FLAG_TRUNCATED) != expect_cut ||
        flag(closing, FLAG_LOOP_SKIPPED) != expect_cut)
      $error("%s: dump at the swap %0d, %0d samples into a %0d-period interval, has TRUNCATED %0d \
and LOOP_SKIPPED %0d", what, t, t - opened, old_tcoh, flag(closing, FLAG_TRUNCATED),
             flag(closing, FLAG_LOOP_SKIPPED));
    if (record_generation(closing) + 1 != record_generation(swap) % 65536)
      $error("%s: dump at the swap has generation %0d, SWAP %0d", what,
             record_generation(closing), record_generation(swap));
    update = update_at(t);
    if (update < 0) $error("%s: no UPDATE for the dump at the swap %0d", what, t);
    else begin
      bit [63:0] angles = record_beat(env.records[update], 3);
      bit [63:0] code = record_beat(env.records[update], 4);
      if (expect_cut && (angles != 0 || code[31:0] != 0))
        $error("%s: UPDATE of the truncated dump carries discriminators %h %h", what, angles,
               code[31:0]);
    end

    // The next interval ends new_tcoh periods on, unless a later swap cuts it
    begin
      bit [511:0] next = env.dumps[channel][at+1];
      longint unsigned spacing = record_time(next) - t;
      longint unsigned full = 64'(new_tcoh * Period);
      foreach (env.swaps[channel][k])
      if (record_time(env.swaps[channel][k]) > t && record_time(env.swaps[channel][k]) - t < full)
        full = record_time(env.swaps[channel][k]) - t;
      if (spacing + 2 < full || spacing > full + 2)
        $error("%s: first dump after the swap %0d samples on, %0d expected", what, spacing, full);
      if (!flag(next, FLAG_FIRST_OF_GEN) || !flag(next, FLAG_WIPED))
        $error("%s: first dump after the swap has flags %h", what, record_flags(next));
    end
    sample_swap(swap, flag(closing, FLAG_TRUNCATED));
    $display("%s: swap at %0d, %0d samples into the interval, truncated %0d, generation %0d", what,
             t, t - opened, flag(closing, FLAG_TRUNCATED), record_generation(swap));
  endfunction

  // The random test's swap cover points, which only these tests reach at a secondary epoch
  function void sample_swap(bit [511:0] swap, bit truncated);
    longint unsigned t = record_time(swap);
    int kind = swap[2*64+4] ? ppy_tb_random_coverage::SwapRecfgSecondary :
        ppy_tb_random_coverage::SwapRecfgCode;
    int epoch = t % 1024 == 0 ? ppy_tb_random_coverage::EpochBlockStart :
        (t % 8 == 0 ? ppy_tb_random_coverage::EpochGroupEdge :
         ppy_tb_random_coverage::EpochInsideGroup);
    coverage.swap_cg.sample(kind, epoch);
    coverage.truncation_cg.sample(kind, truncated);
  endfunction

  task automatic wait_dump_after(longint unsigned t, int count);
    longint unsigned limit = env.cycle + clocks_for(count * 20 + 2, Period);
    while (env.cycle < limit && count_after(t) < count) @(posedge env.core_vif.clk);
    if (count_after(t) < count)
      $error("channel %0d: %0d dumps after %0d, %0d expected", channel, count_after(t), t, count);
  endtask

  function int count_after(longint unsigned t);
    int count = 0;
    if (env.dumps.exists(channel))
      foreach (env.dumps[channel][n]) if (record_time(env.dumps[channel][n]) > t) count++;
    return count;
  endfunction
endclass

// A bandwidth RECFG at the next code epoch, six periods into a 20-period interval
class ppy_tb_test_wiped_recfg_code extends ppy_tb_test_wiped_recfg;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  task automatic body();
    bit [511:0] swap;
    bit [511:0] ack;
    longint unsigned expected;
    wiped_channel();
    if (wipe_time == 0) return;
    expected = wipe_time + (Tcoh + 6) * Period;
    reconfigure(expected - Period / 2, 0, Tcoh, 60, swap, ack);
    if (swap == '0) return;
    if (record_time(swap) + 2 < expected || record_time(swap) > expected + 2)
      $error("RECFG at the code epoch: swap at %0d, epoch expected at %0d", record_time(swap),
             expected);
    wait_dump_after(record_time(swap), 2);
    check_cut(swap, Tcoh, Tcoh, "bandwidth RECFG at a code epoch");
    env.check_lock(channel, 2, "wiped pilot after a cut interval");
  endtask
endclass

// The same RECFG at the next secondary epoch, in the middle of the interval, and a second one
// whose secondary epoch ends an interval
class ppy_tb_test_wiped_recfg_secondary extends ppy_tb_test_wiped_recfg;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  task automatic body();
    bit [511:0] swaps[2];
    bit [511:0] ack;
    longint unsigned expected[2];
    wiped_channel();
    if (wipe_time == 0) return;
    expected[0] = wipe_time + (Tcoh + Length) * Period;
    reconfigure(wipe_time + Tcoh * Period + Period / 2, 1, Tcoh, 60, swaps[0], ack);
    if (swaps[0] == '0) return;
    expected[1] = record_time(swaps[0]) + Tcoh * Period;
    reconfigure(expected[1] - Length * Period / 2, 1, Tcoh, 80, swaps[1], ack);
    if (swaps[1] == '0) return;
    foreach (swaps[k])
    if (record_time(swaps[k]) + 2 < expected[k] || record_time(swaps[k]) > expected[k] + 2)
      $error("RECFG %0d at the secondary epoch: swap at %0d, epoch expected at %0d", k,
             record_time(swaps[k]), expected[k]);
    foreach (swaps[k])
    if (index_at(signal, swaps[k]) != 0 || !swaps[k][2*64+4])
      $error("RECFG %0d: swap at %0d has secondary index %0d and condition bit %0d", k,
             record_time(swaps[k]), index_at(signal, swaps[k]), swaps[k][2*64+4]);
    wait_dump_after(record_time(swaps[1]), 1);
    check_cut(swaps[0], Tcoh, Tcoh, "RECFG at a secondary epoch inside the interval");
    check_cut(swaps[1], Tcoh, Tcoh, "RECFG at a secondary epoch that ends the interval");
    env.check_lock(channel, 2, "wiped pilot after two secondary-epoch swaps");
  endtask
endclass

// RECFGs that change tcoh and the PLL bandwidth together, pushed on the clock at which the
// channel's slot reads the epoch's block, swept over it in 8-sample steps as in the epoch-clock
// test. Each lands on that epoch or one period later, inside the running interval.
class ppy_tb_test_wiped_recfg_clock extends ppy_tb_test_wiped_recfg;
  localparam int Steps = 13;

  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  task automatic body();
    int same_block = 0;
    int later_block = 0;
    int tcoh = Tcoh;
    wiped_channel();
    if (wipe_time == 0) return;
    for (int step = 0; step < Steps; step++) begin
      bit [511:0] swap;
      bit [511:0] ack;
      longint unsigned epoch = record_time(env.swaps[channel][$]);
      longint unsigned epoch_block;
      longint unsigned push_time;
      longint unsigned swap_time;
      int offset = 14 * channel - 20 + 8 * step;
      int new_tcoh = step % 2 == 0 ? 10 : Tcoh;
      do begin
        epoch += Period;
        epoch_block = epoch / 1024;
        push_time   = 64'(longint'(1024 * (epoch_block + 1)) + longint'(offset));
      end while (push_time < env.fe.core_time + 20);
      reconfigure(push_time, 0, new_tcoh, step % 2 == 0 ? 80 : 120, swap, ack);
      if (swap == '0) return;
      swap_time = record_time(swap);
      if (swap_time + 2 >= epoch && swap_time <= epoch + 2) same_block++;
      else if (swap_time + 2 >= epoch + Period && swap_time <= epoch + Period + 2) later_block++;
      else
        $error("step %0d: swap at %0d, epochs at %0d and %0d", step, swap_time, epoch,
               epoch + Period);
      if (record_time(ack) < 1024 * (epoch_block + 1) && (swap_time + 2 < epoch ||
                                                          swap_time > epoch + 2))
        $error("step %0d: RECFG acknowledged at %0d before block %0d was complete, swap at %0d \
instead of the epoch at %0d", step, record_time(ack), epoch_block, swap_time, epoch);
      if (record_time(ack) >= 1024 * (epoch_block + 2) && swap_time + 2 >= epoch &&
          swap_time <= epoch + 2)
        $error("step %0d: RECFG acknowledged at %0d after block %0d was processed, swap at its \
epoch %0d", step, record_time(ack), epoch_block, epoch);
      tcoh = new_tcoh;
    end
    // At 10 periods of the one-block code the lock check needs three dumps to tell lock from noise
    env.note_settings(channel, 2, 4, tcoh);
    wait_dump_after(record_time(env.swaps[channel][$]), 3);
    for (int k = 2; k < env.swaps[channel].size(); k++)
      check_cut(env.swaps[channel][k], k == 2 ? Tcoh : (k % 2 == 1 ? 10 : Tcoh),
                k % 2 == 0 ? 10 : Tcoh, $sformatf("epoch-clock RECFG %0d", k - 2));
    $display("%0d swaps at the epoch of the RECFG's block, %0d one period later", same_block,
             later_block);
    if (same_block == 0 || later_block == 0)
      $error("the sweep did not reach both sides of the slot");
    env.check_lock(channel, 3, "wiped pilot after the epoch-clock sweep");
  endtask
endclass

// TMBOC spacing factor on an L1C-like pilot with a 1,023-chip code (1 ms periods) at 40 samples a
// chip. The channel tracks at d1 = 3, the widest spacing that keeps both taps on the BOC(6,1)
// main lobe, and then at d1 = 1, and the model checks every UPDATE with its factor bit-exactly.
class ppy_tb_test_tmboc_spacing extends ppy_tb_test;
  localparam int Length = 1023;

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
    ppy_tb_signal signal;
    longint unsigned start;
    int channel = rng.below(env.num_channels);
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, Length);
    env.load_code(20, code);
    signal = make_signal(code, MOD_TMBOC, L1ChipRate, L1Carrier, 3.1e6, 950.0, 50.0,
                         env.fe.core_time + 6000);
    env.fe.signals.push_back(signal);
    env.track(channel, DescL1c, signal, 20, 3, 6, 1, 80, 0, 8, start);
    wait_dumps(channel, 5, 3_000_000);
    env.check_lock(channel, 4, "TMBOC at d1 3");

    args = '{default: 0};
    args[0] = 32'(channel);
    args[1] = {3'd0, 5'd2, 3'd0, 5'd1, 16'd0};
    args[5] = common_word5(1, 80, 0, 16);
    env.command(OP_RECFG, args, ACK_OK, ack, "RECFG TMBOC to d1 1");
    wait_dumps(channel, env.dumps[channel].size() + 3, 2_000_000);
  endtask
endclass

// TMBOC spacings past the BOC(6,1) main lobe: TRK and RECFG reject 12 d1 at or above the samples
// per chip with BAD_SPACING, where BOC(1,1) rejects only from 3 d1
class ppy_tb_test_tmboc_spacing_checks extends ppy_tb_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  task automatic body();
    bit code[];
    bit [31:0] args[6];
    bit [511:0] ack;
    ppy_tb_signal signal;
    longint unsigned start;
    int channel = rng.below(env.num_channels);
    int other = (channel + 1) % env.num_channels;
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 1023);
    env.load_code(20, code);
    signal = make_signal(code, MOD_TMBOC, L1ChipRate, L1Carrier, 3.1e6, -420.0, 50.0,
                         env.fe.core_time + 6000);
    env.fe.signals.push_back(signal);

    // The first spacing past the lobe and the last one the BOC(1,1) rule admits
    env.trk_args(args, other, DescL1c, signal, 20, 4, 8, 1, 80, 0, 8, env.fe.core_time - 1);
    env.command(OP_TRK, args, ACK_BAD_SPACING, ack, "TRK TMBOC with d1 4 of 40");
    env.trk_args(args, other, DescL1c, signal, 20, 13, 13, 1, 80, 0, 8, env.fe.core_time - 1);
    env.command(OP_TRK, args, ACK_BAD_SPACING, ack, "TRK TMBOC with d1 13 of 40");
    env.trk_args(args, other, DescE1, signal, 20, 13, 13, 1, 80, 0, 8, env.fe.core_time - 1);
    env.command(OP_TRK, args, ACK_OK, ack, "TRK BOC(1,1) with d1 13 of 40");

    env.track(channel, DescL1c, signal, 20, 3, 6, 1, 80, 0, 8, start);
    args = '{default: 0};
    args[0] = 32'(channel);
    args[1] = {3'd0, 5'd6, 3'd0, 5'd3, 16'd0};
    args[5] = common_word5(2, 80, 0, 8);
    env.command(OP_RECFG, args, ACK_OK, ack, "RECFG TMBOC to d1 3 and tcoh 2");
    wait_dumps(channel, 2, 1_500_000);
    args[1] = {3'd0, 5'd8, 3'd0, 5'd4, 16'd0};
    env.command(OP_RECFG, args, ACK_BAD_SPACING, ack, "RECFG TMBOC to d1 4");
  endtask
endclass

// Code rate words at the limit len x 2^22, where a code period lasts exactly one block. Every
// channel tracks noise with a wide DLL and no carrier loop. It starts at chip 0 with a fraction
// one sample's step less 2^-18 chip, so every epoch falls on a block's first sample and the
// sample before it lies 0x4000 short of the carry, and a word raised by more than about 16 would
// put a second epoch on the block's last sample. The first part runs a 64-chip code at 16
// samples a chip. The second re-tasks every channel to a 128-chip code at 8 samples a chip, and
// every fourth channel takes a Doppler that starts its rate below the limit through the carrier
// ratio. The model checks every DUMP, UPDATE and ACK bit for bit. The test checks on the records
// that no word exceeds the limit and no channel dumps twice in a block, and that the run reached
// both sides of the limit.
class ppy_tb_test_trk_rate_limit extends ppy_tb_test;
  localparam int DescShort = 0;
  localparam int DescLong = 1;
  localparam int SlotShort = 30;
  localparam int SlotLong = 31;
  localparam int ShortLength = 64;
  localparam int LongLength = 128;
  localparam int ShortSpc = 16;
  localparam int LongSpc = 8;
  localparam int DllBw = 255;
  localparam int Parts = 3;
  localparam int DumpsPerPart = 40;

  bit [31:0] long_ratio;
  longint unsigned second_start[int];

  function new(ppy_tb_env test_env);
    super.new(test_env);
    long_ratio = 32'(longint'(L5ChipRate / L5Carrier * TwoTo32));
  endfunction

  // Re-tasking running channels takes about a block a channel
  virtual function longint unsigned cycle_budget();
    return 3_000_000 + 10_240 * longint'(2 * DumpsPerPart + 2 * env.num_channels + 40);
  endfunction

  function bit pulled_below(int channel);
    return channel % 4 == 3;
  endfunction

  task automatic set_descriptor(int index, int spc, bit [31:0] chip_rate, bit [31:0] ratio);
    env.descriptor_spc[index] = spc;
    env.write_reg(16'(desc_addr(index, 0)), 32'(spc));
    env.write_reg(16'(desc_addr(index, 1)), chip_rate);
    env.write_reg(16'(desc_addr(index, 2)), rng.next32());
    env.write_reg(16'(desc_addr(index, 3)), ratio);
    env.write_reg(16'(desc_addr(index, 4)), 0);
  endtask

  // The reference time is the boundary one block back, so it cannot lie ahead of the core's own
  // sample time, and a whole number of periods separates it from any start block.
  task automatic start(int channel, int descriptor, int slot, int length, int spc, int d1, int d2,
                       bit [31:0] doppler, int expect_status, output longint unsigned start_block);
    bit [31:0] args[6];
    bit [511:0] ack;
    longint unsigned blocks = env.fe.core_time / 1024;
    longint unsigned reference_time = 1024 * (blocks > 0 ? blocks - 1 : 0);
    args = '{default: 0};
    args[0] = {8'd0, 8'(slot), 4'd0, 1'b0, 3'(descriptor), 2'd0, 6'(channel)};
    args[1] = {3'd0, 5'(d2), 3'd0, 5'(d1), 2'd0, 14'(length)};
    args[2] = {14'd0, 18'((1 << 18) / spc - 1)};
    args[3] = doppler;
    args[4] = reference_time[31:0];
    args[5] = common_word5(1, 0, 0, DllBw);
    env.command(OP_TRK, args, expect_status, ack, $sformatf(
                "TRK channel %0d, %0d chips at %0d samples a chip, Doppler word %0d", channel,
                length, spc, $signed(doppler)));
    start_block = ack != '0 ? env.ack_start_block(ack) : 0;
  endtask

  function int dumps_from(int channel, longint unsigned t);
    int count = 0;
    if (env.dumps.exists(channel))
      foreach (env.dumps[channel][n]) if (record_time(env.dumps[channel][n]) >= t) count++;
    return count;
  endfunction

  task automatic wait_part(int channel, longint unsigned start_block, string part);
    longint unsigned limit = env.cycle + 10_240 * longint'(DumpsPerPart + 2 * env.num_channels + 8);
    while (env.cycle < limit && dumps_from(channel, 1024 * start_block) < DumpsPerPart)
      @(posedge env.core_vif.clk);
    if (dumps_from(channel, 1024 * start_block) < DumpsPerPart)
      $error("%s: channel %0d has %0d dumps from its start block %0d, %0d expected", part, channel,
             dumps_from(channel, 1024 * start_block), start_block, DumpsPerPart);
  endtask

  task automatic body();
    bit short_code[];
    bit long_code[];
    longint unsigned first_start[int];
    longint unsigned unused;

    env.set_ctrl(0, 1);
    set_descriptor(DescShort, ShortSpc, 32'(ShortLength) << 22, 0);
    set_descriptor(DescLong, LongSpc, 32'(LongLength) << 22, long_ratio);
    random_code(short_code, ShortLength);
    random_code(long_code, LongLength);
    env.load_code(SlotShort, short_code);
    env.load_code(SlotLong, long_code);

    // 64 chips at 16 samples a chip on every channel
    for (int c = 0; c < env.num_channels; c++)
      start(c, DescShort, SlotShort, ShortLength, ShortSpc, 1 + c % 8, 1 + c % 8 + c % 5, 0, ACK_OK,
            first_start[c]);
    for (int c = 0; c < env.num_channels; c++) wait_part(c, first_start[c], "64-chip code");

    // A Doppler that raises the rate past the limit is refused
    start(0, DescLong, SlotLong, LongLength, LongSpc, 1, 2, hz_to_word(300.0), ACK_BAD_RATE,
          unused);

    // 128 chips at 8 samples a chip, every fourth channel below the limit
    for (int c = 0; c < env.num_channels; c++) begin
      bit [31:0] doppler = pulled_below(c) ? hz_to_word(-real'(rng.range(300, 1500))) : 0;
      start(c, DescLong, SlotLong, LongLength, LongSpc, 1 + c % 4, 1 + c % 4 + c % 3, doppler,
            ACK_OK, second_start[c]);
    end
    for (int c = 0; c < env.num_channels; c++) wait_part(c, second_start[c], "128-chip code");
  endtask

  // Part of a record: 0 the 64-chip code, 1 the 128-chip code at the limit, 2 below it
  function int part_of(int channel, longint unsigned t);
    if (!second_start.exists(channel) || t < 1024 * second_start[channel]) return 0;
    return pulled_below(channel) ? 2 : 1;
  endfunction

  function longint unsigned limit_of(int part);
    return longint'(part == 0 ? ShortLength : LongLength) << 22;
  endfunction

  // Record checks that the specification's limit gives directly, and the reach of the run
  virtual function void after_finish();
    string names[Parts] = '{"64 chips", "128 chips", "128 chips with Doppler"};
    int at_limit[Parts] = '{default: 0};
    int under[Parts] = '{default: 0};
    int limited = 0;
    int computed = 0;

    for (int c = 0; c < env.num_channels; c++) begin
      ppy_model_channel channel = env.model.channels[c];
      longint last_block = -1;
      if (channel.dumps_unchecked != 0 || channel.updates_unchecked != 0 || channel.tasks_lost != 0)
        $error("channel %0d: the model left %0d DUMPs, %0d UPDATEs and %0d tasks unchecked", c,
               channel.dumps_unchecked, channel.updates_unchecked, channel.tasks_lost);
      if (channel.updates_checked < 2 * DumpsPerPart)
        $error("channel %0d: %0d UPDATEs checked against the model, at least %0d expected", c,
               channel.updates_checked, 2 * DumpsPerPart);
      if (env.model.loops.rate_limited.exists(c)) begin
        limited += env.model.loops.rate_limited[c];
        computed += env.model.loops.rate_updates[c];
      end
      if (env.dumps.exists(c))
        foreach (env.dumps[c][n]) begin
          longint unsigned t = record_time(env.dumps[c][n]);
          bit [63:0] words = record_beat(env.dumps[c][n], 7);
          if (longint'(t / 1024) == last_block)
            $error("%s: a second dump of channel %0d in block %0d", record_name(env.dumps[c][n]),
                   c, t / 1024);
          last_block = longint'(t / 1024);
          if (longint'(words[63:32]) > limit_of(part_of(c, t)))
            $error("%s: code rate 0x%08x in force, above the limit 0x%08x",
                   record_name(env.dumps[c][n]), words[63:32], limit_of(part_of(c, t)));
        end
    end

    foreach (env.records[n])
    if (record_type(env.records[n]) == REC_UPDATE) begin
      bit [63:0] words = record_beat(env.records[n], 2);
      int part = part_of(record_channel(env.records[n]), record_time(env.records[n]));
      longint unsigned rate = longint'(words[63:32]);
      if (rate == 0 || rate > limit_of(part))
        $error("%s: code rate word 0x%08x outside 1 to 0x%08x", record_name(env.records[n]),
               rate, limit_of(part));
      else if (rate == limit_of(part)) at_limit[part]++;
      else under[part]++;
    end

    $display("rate limit: the model limited %0d of %0d code rate words", limited, computed);
    foreach (names[k]) begin
      $display("rate limit: %s, %0d UPDATEs at the limit 0x%08x, %0d below", names[k],
               at_limit[k], limit_of(k), under[k]);
      if (at_limit[k] == 0 || under[k] == 0)
        $error("rate limit: %s did not reach both sides of the limit", names[k]);
    end
    if (limited == 0) $error("rate limit: the model never limited a code rate word");
  endfunction
endclass

// Code rate words at the top of the range, 255 LSBs below 2^31 - 1. Every channel tracks noise
// with a 1,023- or 600-chip code at 2 samples a chip and a wide DLL, so about half the updates
// ask for more than Wmax, and every fourth channel adds a wide PLL whose carrier steps reach the
// code rate through a 0.75 chip-per-cycle carrier ratio. Every fourth channel has d1 = 0, where
// the early and late sums equal the prompt, so its DLL error is 0 and its word must not move. The model checks every DUMP, UPDATE and
// ACK bit for bit. The test checks on the records that the word stays between Floor and Wmax,
// that it comes back down from Wmax, and that every channel keeps dumping to the end.
//
// On this noise the loops move the word by at most a few thousand LSBs an update, so a word
// below Floor can only come from a sum that wrapped.
class ppy_tb_test_trk_rate_top extends ppy_tb_test;
  localparam int DescTop = 0;
  localparam int DescAided = 1;
  localparam int Slot = 40;
  localparam int Length = 1023;
  localparam int ShortLength = 600;
  localparam int Spc = 2;
  localparam bit [31:0] ChipRate = 32'h7FFF_FF00;
  localparam bit [31:0] AidedRatio = 32'hC000_0000;
  localparam longint unsigned Wmax = 64'h7FFF_FFFF;
  localparam longint unsigned Floor = 64'h7F00_0000;
  localparam int PllBw = 255;
  localparam int FllBw = 40;
  localparam int RunBlocks = 40;

  // The STOPs are pushed at the end of the run, and each may end its channel from the block
  // before the one being received, so the count of dumps stops three blocks short of the end.
  localparam longint unsigned StopMargin = 3 * 1024;

  longint unsigned start_block[int];
  int code_length[int];
  int early_spacing[int];
  longint unsigned run_end;

  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 3_000_000 + 10_240 * longint'(RunBlocks + 2 * env.num_channels + 20);
  endfunction

  function bit aided(int channel);
    return channel % 4 == 3;
  endfunction

  task automatic set_descriptor(int index, bit [31:0] ratio);
    env.descriptor_spc[index] = Spc;
    env.write_reg(16'(desc_addr(index, 0)), 32'(Spc));
    env.write_reg(16'(desc_addr(index, 1)), ChipRate);
    env.write_reg(16'(desc_addr(index, 2)), rng.next32());
    env.write_reg(16'(desc_addr(index, 3)), ratio);
    env.write_reg(16'(desc_addr(index, 4)), 0);
  endtask

  // Explicit code phase at the block boundary one block back, no Doppler
  task automatic start(int channel);
    bit [31:0] args[6];
    bit [511:0] ack;
    longint unsigned blocks = env.fe.core_time / 1024;
    longint unsigned reference_time = 1024 * (blocks > 0 ? blocks - 1 : 0);
    int length = channel % 3 == 1 ? ShortLength : Length;
    int d1 = channel % 4 == 2 ? 0 : 1;
    int dll_bw = rng.range(252, 255);
    int pll_bw = aided(channel) ? PllBw : 0;
    int fll_bw = aided(channel) && channel % 8 == 7 ? FllBw : 0;
    int descriptor = aided(channel) ? DescAided : DescTop;
    args = '{default: 0};
    args[0] = {8'd0, 8'(Slot), 4'd0, 1'b0, 3'(descriptor), 2'd0, 6'(channel)};
    args[1] = {3'd0, 5'(d1 + 1), 3'd0, 5'(d1), 2'd0, 14'(length)};
    args[2] = {14'(rng.below(length)), 18'(rng.below(1 << 18))};
    args[3] = 0;
    args[4] = reference_time[31:0];
    args[5] = common_word5(1, pll_bw, fll_bw, dll_bw);
    env.command(OP_TRK, args, ACK_OK, ack, $sformatf(
                "TRK channel %0d, %0d chips, d1 %0d, PLL %0d, FLL %0d, DLL %0d", channel, length,
                d1, pll_bw, fll_bw, dll_bw));
    code_length[channel] = length;
    early_spacing[channel] = d1;
    start_block[channel] = ack != '0 ? env.ack_start_block(ack) : 0;
  endtask

  task automatic body();
    bit code[];
    longint unsigned last_start = 0;
    env.set_ctrl(0, 1);
    set_descriptor(DescTop, 0);
    set_descriptor(DescAided, AidedRatio);
    random_code(code, Length);
    env.load_code(Slot, code);

    for (int c = 0; c < env.num_channels; c++) begin
      start(c);
      if (start_block[c] > last_start) last_start = start_block[c];
    end
    while (env.fe.core_time < 1024 * (last_start + RunBlocks)) @(posedge env.core_vif.clk);
    run_end = env.fe.core_time;
  endtask

  // Longest code period that a word of at least Floor gives
  function real longest_period(int channel);
    return real'(code_length[channel]) * TwoTo32 / real'(Floor);
  endfunction

  virtual function void after_finish();
    int at_top = 0;
    int below_top = 0;
    int held = 0;
    int released = 0;
    int updates = 0;
    int filter_clipped = 0;
    int aiding_clipped = 0;
    int word_clipped = 0;
    int state_released = 0;

    for (int c = 0; c < env.num_channels; c++) begin
      ppy_model_channel channel = env.model.channels[c];
      ppy_model_loops loops = env.model.loops;
      longint last_block = -1;
      longint unsigned previous = 0;
      longint unsigned lowest = Wmax;
      int channel_top = 0;
      int dumps = env.dumps.exists(c) ? env.dumps[c].size() : 0;
      int minimum;
      string kind;
      if (!start_block.exists(c)) continue;
      minimum = int'($floor(real'(run_end - StopMargin - 1024 * start_block[c]) /
                            longest_period(c))) - 1;

      // model accounting
      if (channel.dumps_unchecked != 0 || channel.updates_unchecked != 0 || channel.tasks_lost != 0)
        $error("channel %0d: the model left %0d DUMPs, %0d UPDATEs and %0d tasks unchecked", c,
               channel.dumps_unchecked, channel.updates_unchecked, channel.tasks_lost);
      if (dumps < int'(channel.dumps_expected))
        $error("channel %0d: %0d dumps read, the model expected %0d", c, dumps,
               channel.dumps_expected);
      if (int'(channel.dumps_expected) < minimum || dumps < minimum)
        $error("channel %0d: %0d dumps read and %0d expected by the model, at least %0d in %0d \
samples", c, dumps, channel.dumps_expected, minimum,
               run_end - StopMargin - 1024 * start_block[c]);
      if (int'(channel.updates_checked) < minimum)
        $error("channel %0d: %0d UPDATEs checked against the model, at least %0d expected", c,
               channel.updates_checked, minimum);
      if (loops.rate_updates.exists(c)) begin
        updates += loops.rate_updates[c];
        filter_clipped += loops.code_filter_clipped[c];
        aiding_clipped += loops.code_aiding_clipped[c];
        word_clipped += loops.code_word_clipped[c];
        state_released += loops.code_state_released[c];
      end

      // one dump a block at most, and the last one close to the end of the run
      if (env.dumps.exists(c))
        foreach (env.dumps[c][n]) begin
          longint unsigned t = record_time(env.dumps[c][n]);
          if (longint'(t / 1024) == last_block)
            $error("%s: a second dump of channel %0d in block %0d", record_name(env.dumps[c][n]),
                   c, t / 1024);
          last_block = longint'(t / 1024);
        end
      if (real'(last_dump_time(c)) + 2.0 * longest_period(c) + 1024.0 < real'(run_end))
        $error("channel %0d: last dump at %0d, the run went on to %0d", c, last_dump_time(c),
               run_end);

      // words in the channel's UPDATE records, in order
      foreach (env.records[n]) begin
        bit [511:0] record = env.records[n];
        longint unsigned rate;
        if (record_type(record) != REC_UPDATE || record_channel(record) != c) continue;
        rate = longint'(record_beat(record, 2) >> 32);
        if (rate < Floor || rate > Wmax)
          $error("%s: code rate word 0x%08x outside 0x%08x to 0x%08x", record_name(record), rate,
                 Floor, Wmax);
        if (early_spacing[c] == 0 && rate != longint'(ChipRate))
          $error("%s: code rate word 0x%08x with no DLL error, 0x%08x expected",
                 record_name(record), rate, ChipRate);
        if (rate == Wmax) begin
          channel_top++;
          if (previous == Wmax) held++;
        end else if (previous == Wmax) released++;
        if (rate < lowest) lowest = rate;
        previous = rate;
      end
      at_top += channel_top;
      kind = aided(c) ? ", aided" : ", d1 1";
      if (early_spacing[c] == 0) kind = ", d1 0";
      below_top += int'(channel.updates_checked) - channel_top;
      $display("rate top: channel %0d, %0d chips%s, %0d dumps (model %0d, at least %0d), %0d \
UPDATEs checked, %0d at Wmax, lowest word 0x%08x", c, code_length[c], kind,
               dumps, channel.dumps_expected, minimum, channel.updates_checked, channel_top,
               lowest);
    end

    $display("rate top: %0d UPDATEs at Wmax, %0d below, %0d held at Wmax, %0d back down from it",
             at_top, below_top, held, released);
    $display("rate top: the model computed %0d updates, saturated the DLL integrator sum %0d \
times, the carrier-aiding sum %0d times and the word sum %0d times, and took C down from the \
top %0d times", updates, filter_clipped, aiding_clipped, word_clipped, state_released);
    if (at_top == 0 || released == 0)
      $error("rate top: the run did not reach Wmax and come back down");
    if (word_clipped == 0 || aiding_clipped == 0 || state_released == 0)
      $error("rate top: the model never saturated both sums of the code rate filter");
  endfunction
endclass
