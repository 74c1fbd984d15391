// Top-level loop tests

// Carrier phase across tcoh 1 -> 20 -> 100 code periods with the PLL bandwidth halved at the
// second change, on a noise-free signal at 1 g (38 Hz/s on L5). A 1,023-chip code at the L5 chip
// rate keeps a period at 0.1 ms, so the three intervals are 0.1, 2 and 10 ms and the test fits a
// CI run; the bandwidths are three times the 10 and 5 Hz of the requirements' example so that the
// loop moves within the run. Channel A takes both changes, channel B only the first and channel
// C none, so B is the run without the second change and C the run without the first. Every
// update of A in the window after a change must keep its phase error within the largest error of
// the run without that change over the window and the same span before it.
class ppy_tb_test_loop_continuity extends ppy_tb_test;
  localparam int CodeLength = 1023;
  localparam int PllFast = 240;
  localparam int PllSlow = 120;
  localparam int DllBw = 8;
  localparam real RateHzS = 38.0;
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

  // Largest phase error in degrees of a channel's UPDATE records in [from, to)
  function real largest(int channel, longint from, longint to, output int count);
    real result = 0.0;
    count = 0;
    foreach (env.records[n]) begin
      bit [511:0] record = env.records[n];
      longint t = longint'(record_time(record));
      if (record_type(record) == REC_UPDATE && record_channel(record) == channel && t >= from &&
          t < to) begin
        bit [63:0] beat = record_beat(record, 3);
        real degrees = 360.0 * real'($signed(beat[31:0])) / 65536.0;
        if (degrees < 0.0) degrees = -degrees;
        if (degrees > result) result = degrees;
        count++;
      end
    end
    return result;
  endfunction

  task automatic body();
    bit code[];
    ppy_tb_signal signal;
    longint unsigned starts[3];
    longint unsigned changes[2];
    longint unsigned windows[2] = '{FirstWindow, SecondWindow};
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
    if (starts[0] != starts[1] || starts[0] != starts[2])
      $display("loop continuity: start blocks %0d %0d %0d", starts[0], starts[1], starts[2]);

    // tcoh 1 -> 20 on A and B, then 20 -> 100 with the PLL halved on A
    while (env.fe.core_time < 1024 * starts[0] + FirstChange) @(posedge env.fe_vif.clk);
    changes[0] = env.fe.core_time;
    change(channels[0], 20, PllFast, "RECFG A to tcoh 20");
    change(channels[1], 20, PllFast, "RECFG B to tcoh 20");
    while (env.fe.core_time < 1024 * starts[0] + SecondChange) @(posedge env.fe_vif.clk);
    changes[1] = env.fe.core_time;
    change(channels[0], 100, PllSlow, "RECFG A to tcoh 100 and half the PLL bandwidth");
    while (env.fe.core_time < 1024 * starts[0] + RunEnd) @(posedge env.fe_vif.clk);
    env.drain();

    for (int c = 0; c < 2; c++) begin
      int seen_count;
      int reference_count;
      int reference = c == 0 ? channels[2] : channels[1];
      // signed times, as a window may reach back before the first sample
      real seen = largest(channels[0], longint'(changes[c]), longint'(changes[c] + windows[c]),
                          seen_count);
      real envelope = largest(reference, longint'(changes[c]) - longint'(windows[c]),
                              longint'(changes[c] + windows[c]), reference_count);
      int earlier_count;
      real earlier = largest(channels[0], longint'(changes[c]) - longint'(windows[c]),
                             longint'(changes[c]), earlier_count);
      $display("loop continuity: change %0d at sample %0d, largest phase error %.3f deg over %0d \
updates (%.3f deg before), envelope without the change %.3f deg over %0d updates", c + 1,
               changes[c], seen, seen_count, earlier, envelope, reference_count);
      if (seen_count < 2 || reference_count < 4)
        $error("loop continuity: change %0d has %0d updates after it and %0d in its reference",
               c + 1, seen_count, reference_count);
      else if (seen > envelope)
        $error("loop continuity: change %0d moves the phase error to %.3f deg, %.3f deg without it",
               c + 1, seen, envelope);
    end
  endtask
endclass

// Early spacing against the BOC(1,1) main lobe on E1C at 40 samples a chip. TRK and RECFG with
// 3 d1 at or above the samples per chip are rejected with BAD_SPACING, before the tcoh check, on
// BOC(1,1) and TMBOC descriptors alike. The channel then tracks at 0.1 chip and is moved to
// 13 samples, the last spacing accepted, where the spacing factor sits on its clamp, and the
// model checks every UPDATE of both spacings bit-exactly.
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
    random_code(code, 4092);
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
