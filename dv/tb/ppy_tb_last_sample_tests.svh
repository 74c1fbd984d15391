// Top-level tests of code epochs on the last sample of a block

// A code rate word of 0x7FFF_FFFF moves the code by 1,023 x rate, just under 511.5 chips, from
// the first to the last sample of a block. A block that starts between 511 and 511.5 chips
// before the code end therefore holds one epoch, on sample 1,023. The channels of descriptor 0
// run at that word on a 1,023-chip code at 2 samples a chip with every loop bandwidth 0, so the
// words keep their TRK values and the test places and predicts every epoch with integer
// arithmetic of its own.
virtual class ppy_tb_last_sample_test extends ppy_tb_epoch_test;
  localparam int Length = 1023;
  localparam int Spc = 2;
  localparam longint unsigned Rate = 64'h7FFF_FFFF;
  localparam longint unsigned Period = longint'(Length) << 32;
  localparam longint unsigned FineStep = 64'd1 << 14;
  localparam longint unsigned Chip = 64'd1 << 32;

  // The IF word gives whole carrier cycles a block, so the carrier phase against the generator
  // does not depend on the start block
  localparam bit [31:0] IfWord = 32'd5 << 22;

  // Positions at a block start. From the edge on, the block holds an epoch on sample 1,023,
  // and below 512 chips the block starts more than 511 chips before the code end.
  localparam longint unsigned LastSampleEdge = (64'd1023 << 31) + 64'd1023;
  localparam longint unsigned FarLimit = 64'd512 << 32;

  localparam int DescLast = 0;
  localparam int CodeSlotFirst = 100;
  localparam int StartBlock = 1;
  localparam real CarrierToNoise = 55.0;

  // Per channel: code, TRK phase, reference sample, Doppler, settings and the TRK's results
  int channel_code[];
  int plan_chip[];
  int plan_fine[];
  longint unsigned plan_reference[];
  bit [31:0] plan_doppler[];
  real plan_phase[];
  int plan_d1[];
  int plan_d2[];
  int plan_tcoh[];
  bit codes[][];
  longint unsigned start_blocks[int];
  int start_generation[int];

  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  function void size_plan(int n, int code_count);
    channel_code = new[n];
    plan_chip = new[n];
    plan_fine = new[n];
    plan_reference = new[n];
    plan_doppler = new[n];
    plan_phase = new[n];
    plan_d1 = new[n];
    plan_d2 = new[n];
    plan_tcoh = new[n];
    codes = new[code_count];
    foreach (codes[k]) random_code(codes[k], Length);
  endfunction

  // Code arithmetic

  // Code position in 2^-32 chips at sample t, from the TRK phase at the reference sample
  function longint unsigned position(int channel, longint unsigned t);
    longint unsigned start = (longint'(plan_chip[channel]) << 32) +
        (longint'(plan_fine[channel]) << 14);
    longint unsigned delta = (t - plan_reference[channel]) & 64'hFFFF_FFFF;
    return (start + (Rate * delta) % Period) % Period;
  endfunction

  // First sample after t whose step wraps the chip index
  function longint unsigned next_epoch(int channel, longint unsigned t);
    longint unsigned x = position(channel, t);
    return t + (Period - x + Rate - 1) / Rate;
  endfunction

  function bit is_epoch(int channel, longint unsigned t);
    return position(channel, t) < Rate;
  endfunction

  // Phase at the reference sample that puts the code at `wanted` on the first sample of the
  // block, lowered by less than 2^14 LSBs so the 18-bit TRK fraction holds it exactly
  function void place(int channel, int block, longint unsigned wanted,
                      longint unsigned reference_sample);
    longint unsigned delta = 1024 * longint'(block) - reference_sample;
    longint unsigned aligned = wanted - (wanted + delta) % FineStep;
    longint unsigned start = (aligned + Period - (Rate * delta) % Period) % Period;
    plan_reference[channel] = reference_sample;
    plan_chip[channel] = int'(start >> 32);
    plan_fine[channel] = int'((start & 64'hFFFF_FFFF) >> 14);
    if (position(channel, 1024 * longint'(block)) != aligned)
      $error("channel %0d: placement at block %0d gives %h, %h wanted", channel, block,
             position(channel, 1024 * longint'(block)), aligned);
  endfunction

  // Latest reference sample up to `latest` at which the TRK fraction holds `wanted` exactly.
  // The rate is -1 modulo 2^14, so each sample of reference moves the low bits by one.
  function longint unsigned exact_reference(int block, longint unsigned wanted,
                                            longint unsigned latest);
    longint unsigned first = (wanted + 1024 * longint'(block)) % FineStep;
    if (first > latest) begin
      $error("no reference sample up to %0d holds %h exactly at block %0d", latest, wanted,
             block);
      return first;
    end
    return first + FineStep * ((latest - first) / FineStep);
  endfunction

  // Blocks of the run that start more than 511 chips before the code end and hold an epoch
  function int far_blocks(int channel, int first, int last);
    int count = 0;
    for (int b = first; b <= last; b++) begin
      longint unsigned x = position(channel, 1024 * longint'(b));
      if (x >= LastSampleEdge && x < FarLimit) count++;
    end
    return count;
  endfunction

  // Dumps that the epochs give, from the start block up to the limit, with swaps at the
  // listed samples applying the listed tcoh. A swap is a dump only if an interval is open.
  function void expected_dumps(int channel, longint unsigned swap_times[$], int swap_tcoh[$],
                               longint unsigned limit, ref longint unsigned times[$],
                               ref bit truncated[$], ref int generations[$]);
    longint unsigned t = 1024 * start_blocks[channel];
    int tcoh = plan_tcoh[channel];
    int generation = start_generation[channel];
    int periods = 0;
    bit open = 0;
    int next_swap = 0;
    times.delete();
    truncated.delete();
    generations.delete();
    foreach (swap_times[k])
    if (!is_epoch(channel, swap_times[k]))
      $error("channel %0d: swap at %0d is not an epoch of the arithmetic", channel,
             swap_times[k]);
    forever begin
      bit swap;
      t = next_epoch(channel, t);
      if (t >= limit) break;
      swap = next_swap < swap_times.size() && swap_times[next_swap] == t;
      if (open) begin
        periods++;
        if (periods >= tcoh || swap) begin
          times.push_back(t);
          truncated.push_back(periods < tcoh);
          generations.push_back(generation & 16'hffff);
          periods = 0;
        end
      end
      open = 1;
      if (swap) begin
        generation++;
        tcoh = swap_tcoh[next_swap];
        periods = 0;
        next_swap++;
      end
    end
  endfunction

  // Every DUMP of the channel before the limit against the arithmetic: time, truncation,
  // generation and the words in force
  function int check_dumps(int channel, longint unsigned swap_times[$], int swap_tcoh[$],
                           longint unsigned limit, string what);
    longint unsigned times[$];
    bit truncated[$];
    int generations[$];
    int seen = 0;
    expected_dumps(channel, swap_times, swap_tcoh, limit, times, truncated, generations);
    if (env.dumps.exists(channel))
      foreach (env.dumps[channel][n]) begin
        bit [511:0] record = env.dumps[channel][n];
        bit [63:0] words = record_beat(record, 7);
        if (record_time(record) >= limit) continue;
        if (words[63:32] != Rate[31:0])
          $error("%s: %s carries code rate %h", what, record_name(record), words[63:32]);
        if (seen >= times.size()) begin
          $error("%s: %s, the arithmetic gives no more dumps before %0d", what,
                 record_name(record), limit);
        end else if (record_time(record) != times[seen] ||
                     flag(record, FLAG_TRUNCATED) != truncated[seen] ||
                     record_generation(record) != generations[seen]) begin
          $error("%s: %s truncated %0b, the arithmetic gives t %0d gen %0d truncated %0b", what,
                 record_name(record), flag(record, FLAG_TRUNCATED), times[seen],
                 generations[seen], truncated[seen]);
        end
        seen++;
      end
    if (seen != times.size())
      $error("%s: channel %0d has %0d dumps before %0d, the arithmetic gives %0d", what, channel,
             seen, limit, times.size());
    return seen;
  endfunction

  // Stimulus and commands

  task automatic write_last_descriptor();
    env.descriptor_spc[DescLast] = Spc;
    env.write_reg(16'(desc_addr(DescLast, 0)), 32'(Spc));
    env.write_reg(16'(desc_addr(DescLast, 1)), Rate[31:0]);
    env.write_reg(16'(desc_addr(DescLast, 2)), IfWord);
    env.write_reg(16'(desc_addr(DescLast, 3)), 32'd0);
    env.write_reg(16'(desc_addr(DescLast, 4)), 32'd0);
  endtask

  // Signal whose code runs half a sample ahead of the channel's NCO
  function ppy_tb_signal last_signal(int channel);
    ppy_tb_signal signal = new();
    real chips_per_sample = real'(Rate) / TwoTo32;
    signal.code = codes[channel_code[channel]];
    signal.modulation = MOD_BPSK;
    signal.chip_rate_hz = chips_per_sample * SampleRateHz;
    signal.rf_hz = 0.0;
    signal.if_hz = real'(IfWord) / TwoTo32 * SampleRateHz;
    signal.doppler_hz = real'($signed(plan_doppler[channel])) / TwoTo32 * SampleRateHz;
    signal.phase_at_zero = plan_phase[channel];
    signal.amplitude = amplitude_for(CarrierToNoise);
    signal.chips_at_zero = real'(plan_chip[channel]) + real'(plan_fine[channel]) / 262144.0 -
        (real'(plan_reference[channel]) - 0.5) * chips_per_sample;
    return signal;
  endfunction

  task automatic trk_last(int channel);
    bit [31:0] args[6];
    bit [511:0] ack;
    args[0] = {8'd0, 8'(CodeSlotFirst + channel_code[channel]), 4'd0, 1'b0, 3'(DescLast), 2'd0,
               6'(channel)};
    args[1] = {3'd0, 5'(plan_d2[channel]), 3'd0, 5'(plan_d1[channel]), 2'd0, 14'(Length)};
    args[2] = {14'(plan_chip[channel]), 18'(plan_fine[channel])};
    args[3] = plan_doppler[channel];
    args[4] = plan_reference[channel][31:0];
    args[5] = common_word5(plan_tcoh[channel], 0, 0, 0);
    env.command(OP_TRK, args, ACK_OK, ack, $sformatf("TRK channel %0d", channel));
    note_start(channel, ack);
  endtask

  function void note_start(int channel, bit [511:0] ack);
    if (ack == '0) return;
    start_blocks[channel] = env.ack_start_block(ack);
    start_generation[channel] = record_generation(ack);
  endfunction

  // Each TRK goes in after its channel's slot of the block before, so no start block lies
  // before the block being received, and well clear of the slot, so reruns get the same start
  // blocks
  function int trk_block(int channel);
    return StartBlock + channel / 12;
  endfunction

  task automatic reach_trk(int channel);
    reach(trk_block(channel), (3 + 136 * channel) / 10 + 100);
  endtask

  function void model_totals(output int unsigned checked, output int unsigned unchecked,
                             output int unsigned lost);
    checked = 0;
    unchecked = 0;
    lost = 0;
    foreach (env.model.channels[c]) begin
      checked += env.model.channels[c].dumps_checked;
      unchecked += env.model.channels[c].dumps_unchecked + env.model.channels[c].updates_unchecked;
      lost += env.model.channels[c].tasks_lost;
    end
  endfunction

  // Every DUMP record of the run checked bit for bit by the model since the totals given
  function void check_model_coverage(int unsigned checked_before, int unsigned unchecked_before,
                                     int unsigned lost_before, string what);
    int unsigned checked, unchecked, lost;
    int records = env.type_count.exists(int'(REC_DUMP)) ? int'(env.type_count[int'(REC_DUMP)]) : 0;
    model_totals(checked, unchecked, lost);
    $display("%s: %0d DUMP records, %0d checked bit-exactly by the model", what, records,
             checked - checked_before);
    if (checked - checked_before != records)
      $error("%s: the model checked %0d of %0d DUMP records", what, checked - checked_before,
             records);
    if (unchecked != unchecked_before || lost != lost_before)
      $error("%s: the model skipped %0d records and lost %0d tasks", what,
             unchecked - unchecked_before, lost - lost_before);
  endfunction
endclass

// RECFGs aimed at epochs on sample 1,023 of blocks that start more than 511 chips before the
// code end. Channel 0 starts at chip 508 and 3/4 at sample 0, so block 6 starts at chip 511 just
// below 3/4 and its epoch is sample 7,167. Other channels cut a tcoh 2 interval there, sit one
// LSB either side of the edge at block 16, or take a secondary-epoch RECFG after a SYNC. The
// channels that no command addresses must match a run without the RECFGs and the SYNC.
class ppy_tb_test_epoch_last_sample extends ppy_tb_last_sample_test;
  localparam int Roles = 11;
  localparam int RoleExact = 0;
  localparam int RoleTruncated = 1;
  localparam int RoleEdgeAbove = 2;
  localparam int RoleEdgeBelow = 3;
  localparam int RoleHalfAbove = 4;
  localparam int RoleHalfBelow = 5;
  localparam int RoleSecondary = 6;
  localparam int RoleCopy = 7;
  localparam int RoleWide = 8;
  localparam int RoleNarrow = 9;
  localparam int RoleRandom = 10;

  localparam int DescWide = 1;
  localparam int DescNarrow = 2;
  localparam int NarrowLength = 511;
  localparam int NarrowSpc = 8;
  localparam bit [31:0] NarrowRate = 32'h2000_0000;
  localparam bit [31:0] NarrowIf = 32'd3 << 22;
  localparam int WidePll = 80;
  localparam int WideDll = 16;

  localparam int ExactBlock = 6;
  localparam int ExactChip = 508;
  localparam int ExactFine = 18'h30000;
  localparam longint unsigned ExactEpoch = 7167;
  localparam longint unsigned ExactNextEpoch = 9213;
  localparam int EdgeBlock = 16;
  localparam int SecondaryBlock = 20;
  localparam int SyncBlock = 3;
  localparam int SyncLength = 3;
  localparam int SyncSlot = 50;
  localparam int SyncFollowTcoh = 2;
  localparam int PushOffset = 760;
  localparam int EndBlock = 24;
  localparam longint unsigned HalfMargin = 64'd1 << 16;

  int role[];
  int role_channels[Roles][$];
  bit narrow_code[];
  bit overlay[];
  ppy_tb_signal signals[];

  // Results of a run
  longint unsigned ack_times[int][$];
  longint unsigned first_starts[int];
  bit [511:0] first_records[int][$];
  bit [511:0] second_records[int][$];

  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 3_000_000;
  endfunction

  function bit addressed(int channel);
    return role[channel] <= RoleSecondary;
  endfunction

  function string role_name(int r);
    case (r)
      RoleExact: return "exact";
      RoleTruncated: return "truncated";
      RoleEdgeAbove: return "edge above";
      RoleEdgeBelow: return "edge below";
      RoleHalfAbove: return "half above";
      RoleHalfBelow: return "half below";
      RoleSecondary: return "secondary";
      RoleCopy: return "copy";
      RoleWide: return "wide";
      RoleNarrow: return "narrow";
      default: return "random";
    endcase
  endfunction

  function void set_role(int channel, int r);
    role[channel] = r;
    role_channels[r].push_back(channel);
  endfunction

  // Channel 0 takes the case as found. The full build repeats the addressed roles at other
  // slots, the last channel taking the case again.
  function void make_roles();
    int n = env.num_channels;
    int rest[$];
    int order[$];
    int secondary;
    role = new[n];
    foreach (role_channels[r]) role_channels[r].delete();
    set_role(0, RoleExact);

    // The sync job needs the channel running from block 1
    secondary = 1 + int'(rng.below(n > 12 ? 11 : n - 1));
    set_role(secondary, RoleSecondary);
    for (int c = 1; c < n; c++) if (c != secondary) rest.push_back(c);
    rest.shuffle();

    if (n > 8) begin
      int kept[$];
      set_role(n - 1, RoleExact);
      foreach (rest[k]) if (rest[k] != n - 1) kept.push_back(rest[k]);
      rest = kept;
      order = {RoleTruncated, RoleTruncated, RoleEdgeAbove, RoleEdgeAbove, RoleEdgeBelow,
               RoleEdgeBelow, RoleHalfAbove, RoleHalfBelow};
      repeat (4) order.push_back(RoleCopy);
      repeat (8) order.push_back(RoleWide);
      repeat (8) order.push_back(RoleNarrow);
    end else begin
      order = {RoleTruncated, RoleEdgeAbove, RoleEdgeBelow, RoleCopy, RoleWide, RoleNarrow};
    end
    foreach (rest[k]) set_role(rest[k], k < order.size() ? order[k] : RoleRandom);
  endfunction

  function void plan_last(int channel, int r);
    longint unsigned latest = 1024 * longint'(trk_block(channel));
    plan_doppler[channel] = hz_to_word(real'(rng.range(-900, 900)));
    plan_phase[channel] = rng.uniform();
    plan_d1[channel] = rng.range(1, 3);
    plan_d2[channel] = rng.range(plan_d1[channel], 12);
    plan_tcoh[channel] = 1;
    case (r)
      RoleExact, RoleTruncated, RoleCopy: begin
        plan_chip[channel] = ExactChip;
        plan_fine[channel] = ExactFine;
        plan_reference[channel] = 0;
        if (r == RoleCopy) plan_tcoh[channel] = rng.range(1, 3);
      end
      RoleEdgeAbove, RoleEdgeBelow: begin
        longint unsigned wanted = LastSampleEdge - (r == RoleEdgeBelow ? 1 : 0);
        place(channel, EdgeBlock, wanted, exact_reference(EdgeBlock, wanted, latest));
      end
      RoleHalfAbove, RoleHalfBelow: begin
        longint unsigned wanted = r == RoleHalfAbove ? LastSampleEdge + HalfMargin :
            LastSampleEdge - HalfMargin;
        place(channel, EdgeBlock, wanted, 0);
        plan_tcoh[channel] = 2;
      end
      RoleSecondary: begin
        place(channel, SecondaryBlock, (64'd511 << 32) + 64'hC000_0000, 0);
        plan_doppler[channel] = 0;
        plan_phase[channel] = 0.02;
      end
      default: begin
        plan_chip[channel] = rng.range(0, Length - 1);
        plan_fine[channel] = rng.range(0, (1 << 18) - 1);
        plan_reference[channel] = 0;
        plan_tcoh[channel] = rng.range(1, 3);
      end
    endcase
  endfunction

  function void make_plan();
    int n = env.num_channels;
    make_roles();
    size_plan(n, n > 12 ? 13 : n);
    signals = new[n];
    for (int c = 0; c < n; c++) begin
      channel_code[c] = n > 12 ? c % 13 : c;
      if (role[c] == RoleWide || role[c] == RoleNarrow) continue;
      plan_last(c, role[c]);
      signals[c] = last_signal(c);
    end
    random_code(narrow_code, NarrowLength);
    do random_code(overlay, SyncLength); while (overlay[0] == overlay[1] && overlay[1] == overlay[2]);

    // The wipe and the secondary epochs fall where the generator's secondary index is 0
    foreach (role_channels[RoleSecondary][k]) begin
      int channel = role_channels[RoleSecondary][k];
      ppy_tb_signal signal = signals[channel];
      longint unsigned aim = next_epoch(channel, 1024 * SecondaryBlock - 1);
      signal.secondary = overlay;
      signal.secondary_offset = 0;
      signal.secondary_offset = (SyncLength - signal.secondary_index_at_epoch(
                                 env.fe.time_of(aim))) % SyncLength;
    end

    for (int c = 0; c < n; c++) begin
      if (role[c] == RoleWide)
        signals[c] = make_signal(codes[channel_code[c]], MOD_BPSK, L5ChipRate, L5Carrier, 0.7e6,
                                 real'(rng.range(-3000, 3000)), 50.0, 64'(rng.below(4092)));
      if (role[c] == RoleNarrow)
        signals[c] = make_signal(narrow_code, MOD_BPSK, SampleRateHz / NarrowSpc, 0.0,
                                 real'(NarrowIf) / TwoTo32 * SampleRateHz,
                                 real'(rng.range(-900, 900)), 50.0, 64'(rng.below(4088)));
      if (role[c] == RoleWide || role[c] == RoleNarrow) begin
        plan_d1[c] = rng.range(1, 2);
        plan_d2[c] = rng.range(plan_d1[c], 6);
        plan_tcoh[c] = role[c] == RoleWide ? 1 : rng.range(1, 2);
      end
    end
  endfunction

  task automatic set_descriptors();
    write_last_descriptor();
    env.set_descriptor(DescWide, 4, MOD_BPSK, 0, L5ChipRate, 0.7e6, L5Carrier);
    env.descriptor_spc[DescNarrow] = NarrowSpc;
    env.write_reg(16'(desc_addr(DescNarrow, 0)), 32'(NarrowSpc));
    env.write_reg(16'(desc_addr(DescNarrow, 1)), NarrowRate);
    env.write_reg(16'(desc_addr(DescNarrow, 2)), NarrowIf);
    env.write_reg(16'(desc_addr(DescNarrow, 3)), 32'd0);
    env.write_reg(16'(desc_addr(DescNarrow, 4)), 32'd0);
  endtask

  task automatic trk_ordinary(int channel);
    bit [31:0] args[6];
    bit [511:0] ack;
    bit wide = role[channel] == RoleWide;
    longint unsigned reference_sample = 1024 * (env.fe.core_time / 1024);
    env.trk_args(args, channel, wide ? DescWide : DescNarrow, signals[channel],
                 wide ? CodeSlotFirst + channel_code[channel] : CodeSlotFirst - 1, plan_d1[channel],
                 plan_d2[channel], plan_tcoh[channel], wide ? WidePll : 0, 0, wide ? WideDll : 0,
                 reference_sample);
    env.command(OP_TRK, args, ACK_OK, ack, $sformatf("TRK channel %0d", channel));
    note_start(channel, ack);
  endtask

  task automatic recfg(int channel, bit secondary_epoch, int d1, int d2, int tcoh, string what);
    bit [31:0] args[6];
    bit [511:0] ack;
    args = '{default: 0};
    args[0] = {23'd0, secondary_epoch, 2'd0, 6'(channel)};
    args[1] = {3'd0, 5'(d2), 3'd0, 5'(d1), 16'd0};
    args[5] = common_word5(tcoh, 0, 0, 0);
    env.command(OP_RECFG, args, ACK_OK, ack, $sformatf("%s, channel %0d", what, channel));
    if (ack != '0) ack_times[channel].push_back(record_time(ack));
  endtask

  // Roles

  task automatic run_exact(int channel);
    reach(ExactBlock, PushOffset);
    recfg(channel, 0, 3, 9, 2, "RECFG at the epoch on sample 7,167");
  endtask

  task automatic run_truncated(int channel);
    reach(ExactBlock - 1, PushOffset);
    recfg(channel, 0, 2, 6, 2, "RECFG to tcoh 2 at sample 5,121");
    reach(ExactBlock, PushOffset);
    recfg(channel, 0, 4, 12, 3, "RECFG one period into a tcoh 2 interval at sample 7,167");
  endtask

  task automatic run_edge(int channel);
    reach(EdgeBlock, PushOffset);
    recfg(channel, 0, plan_d1[channel] + 1, plan_d2[channel] + 2, 2, $sformatf(
          "RECFG of the %s role at block %0d", role_name(role[channel]), EdgeBlock));
  endtask

  task automatic run_secondary(int channel);
    bit [31:0] args[6];
    bit [511:0] ack;
    reach(SyncBlock, PushOffset);
    args = '{default: 0};
    args[0] = 32'(channel);
    args[1] = {1'b0, 3'd1, 1'b0, 11'(SyncLength), 6'd0, 10'(SyncSlot)};
    args[5] = common_word5(SyncFollowTcoh, 0, 0, 0);
    env.command(OP_SYNC, args, ACK_OK, ack, $sformatf("SYNC of channel %0d", channel));
    if (ack != '0) ack_times[channel].push_back(record_time(ack));
    wait_swap_count(channel, 2, 10240 * (SecondaryBlock - SyncBlock));
    if (swap_count(channel) < 2) begin
      $error("channel %0d: no wipe before block %0d", channel, SecondaryBlock);
      return;
    end
    reach(SecondaryBlock, PushOffset);
    recfg(channel, 1, 2, 6, 1, "RECFG at the secondary epoch on a sample 1,023");
  endtask

  task automatic run_roles();
    foreach (role_channels[RoleExact][k]) begin
      int channel = role_channels[RoleExact][k];
      fork
        run_exact(channel);
      join_none
    end
    foreach (role_channels[RoleTruncated][k]) begin
      int channel = role_channels[RoleTruncated][k];
      fork
        run_truncated(channel);
      join_none
    end
    for (int r = RoleEdgeAbove; r <= RoleHalfBelow; r++)
    foreach (role_channels[r][k]) begin
      int channel = role_channels[r][k];
      fork
        run_edge(channel);
      join_none
    end
    foreach (role_channels[RoleSecondary][k]) begin
      int channel = role_channels[RoleSecondary][k];
      fork
        run_secondary(channel);
      join_none
    end
    wait fork;
  endtask

  // One run from a core reset, with or without the RECFGs and the SYNC
  task automatic one_run(bit with_commands);
    env.set_ctrl(0, 1);
    set_descriptors();
    foreach (codes[k]) env.load_code(CodeSlotFirst + k, codes[k]);
    env.load_code(CodeSlotFirst - 1, narrow_code);
    env.load_secondary(SyncSlot, overlay);
    env.fe.signals.delete();
    foreach (signals[c]) env.fe.signals.push_back(signals[c]);
    start_blocks.delete();
    start_generation.delete();
    ack_times.delete();
    if (env.fe.core_time >= 1024 * StartBlock) $error("set-up ran past block %0d", StartBlock);

    // The roles start beside the TRKs, so the SYNC goes in at its block on the full build too.
    // They run in a process of their own, because a wait fork here would also wait for the
    // environment's background processes.
    fork
      if (with_commands) run_roles();
      for (int c = 0; c < env.num_channels; c++) begin
        reach_trk(c);
        if (role[c] == RoleWide || role[c] == RoleNarrow) trk_ordinary(c);
        else trk_last(c);
      end
    join
    reach(EndBlock, 0);
  endtask

  // Checks

  // The arithmetic itself on the case as found, before any record is looked at
  function void check_case_arithmetic();
    int channel = role_channels[RoleExact][0];
    longint unsigned x = position(channel, 1024 * ExactBlock);
    $display("case: block %0d starts at chip %0d fraction %h, %.6f chips before the code end",
             ExactBlock, x >> 32, x & 64'hFFFF_FFFF, real'(Period - x) / TwoTo32);
    if (x >> 32 != 511 || (x & 64'hFFFF_FFFF) != 64'hC000_0000 - 1024 * ExactBlock)
      $error("case: block %0d starts at %h, chip 511 and 0xC000_0000 less %0d expected",
             ExactBlock, x, 1024 * ExactBlock);
    if (next_epoch(channel, 1024 * ExactBlock - 1) != ExactEpoch ||
        next_epoch(channel, ExactEpoch) != ExactNextEpoch)
      $error("case: epochs at %0d and %0d, %0d and %0d expected", next_epoch(
             channel, 1024 * ExactBlock - 1), next_epoch(channel, ExactEpoch), ExactEpoch,
             ExactNextEpoch);
    foreach (role_channels[RoleEdgeAbove][k])
    if (next_epoch(role_channels[RoleEdgeAbove][k], 1024 * EdgeBlock - 1) != 1024 * EdgeBlock + 1023)
      $error("case: the edge above has no epoch on sample 1,023 of block %0d", EdgeBlock);
    foreach (role_channels[RoleEdgeBelow][k])
    if (next_epoch(role_channels[RoleEdgeBelow][k], 1024 * EdgeBlock - 1) != 1024 * EdgeBlock + 1024)
      $error("case: the edge below has an epoch before sample 0 of block %0d", EdgeBlock + 1);
    foreach (role_channels[RoleSecondary][k])
    if (next_epoch(role_channels[RoleSecondary][k], 1024 * SecondaryBlock - 1) !=
        1024 * SecondaryBlock + 1023 || far_blocks(role_channels[RoleSecondary][k],
                                                    SecondaryBlock, SecondaryBlock) != 1)
      $error("case: the secondary role has no epoch on sample 1,023 of block %0d", SecondaryBlock);
  endfunction

  // The swap that a command taken while block T arrives must make. Its ACK must show the commit
  // after the channel's slot of block T - 1 and before block T is processed. The ACK follows
  // the commit by 2 to 23 clocks and carries the time of the next sample taken.
  function longint unsigned aimed_swap(int channel, int k, int block, bit secondary);
    longint unsigned t = 1024 * longint'(block) - 1;
    longint unsigned earliest = 1024 * longint'(block) + (19 + 136 * channel) / 10 + 5;
    if (!ack_times.exists(channel) || ack_times[channel].size() <= k) begin
      $error("channel %0d: no ACK of command %0d", channel, k);
    end else if (ack_times[channel][k] < earliest ||
                 ack_times[channel][k] > 1024 * longint'(block) + 1020) begin
      $error("channel %0d: command %0d acknowledged at %0d, outside %0d to %0d", channel, k,
             ack_times[channel][k], earliest, 1024 * longint'(block) + 1020);
    end
    do t = next_epoch(channel, t);
    while (secondary && !secondary_epoch_at(channel, t));
    return t;
  endfunction

  function bit secondary_epoch_at(int channel, longint unsigned t);
    return signals[channel].secondary_index_at_epoch(env.fe.time_of(t)) == 0;
  endfunction

  function bit [31:0] swap_version(int channel, int k);
    return 32'(record_beat(env.swaps[channel][k], 2) & 64'hF);
  endfunction

  // Swap times, the dumps at them and every dump of the channels of descriptor 0
  function void check_run(bit with_commands);
    string what = with_commands ? "run with RECFGs" : "run without RECFGs";
    longint unsigned limit = 1024 * longint'(EndBlock - 1);
    int dumps = 0;
    int swaps = 0;
    for (int c = 0; c < env.num_channels; c++) begin
      longint unsigned times[$];
      int tcohs[$];
      string label = $sformatf("%s, %s channel %0d", what, role_name(role[c]), c);
      if (role[c] == RoleWide || role[c] == RoleNarrow) continue;
      if (with_commands) begin
        case (role[c])
          RoleExact: begin
            times = {aimed_swap(c, 0, ExactBlock, 0)};
            tcohs = {2};
            if (times[0] != ExactEpoch)
              $error("%s: aimed at %0d, not the case's %0d", label, times[0], ExactEpoch);
          end
          RoleTruncated: begin
            times = {aimed_swap(c, 0, ExactBlock - 1, 0), aimed_swap(c, 1, ExactBlock, 0)};
            tcohs = {2, 3};
          end
          RoleEdgeAbove, RoleEdgeBelow, RoleHalfAbove, RoleHalfBelow: begin
            times = {aimed_swap(c, 0, EdgeBlock, 0)};
            tcohs = {2};
          end
          RoleSecondary: begin
            if (swap_count(c) != 3) begin
              $error("%s: %0d SWAP records, the restart, the wipe and a RECFG expected", label,
                     swap_count(c));
              continue;
            end
            times = {aimed_swap(c, 0, SyncBlock, 0), record_time(env.swaps[c][1]),
                     aimed_swap(c, 1, SecondaryBlock, 1)};
            tcohs = {plan_tcoh[c], SyncFollowTcoh, 1};
            if (!secondary_epoch_at(c, times[1]))
              $error("%s: wipe at %0d, where the generator's secondary index is not 0", label,
                     times[1]);
            if (times[2] != next_epoch(c, 1024 * SecondaryBlock - 1))
              $error("%s: the secondary epoch aimed at is %0d, not the one on sample 1,023", label,
                     times[2]);
            if ((record_beat(env.swaps[c][2], 2) & 64'h10) == 0)
              $error("%s: the RECFG SWAP lacks the secondary-epoch condition", label);
          end
          default: ;
        endcase
      end
      expect_swaps(c, times, label);
      swaps += swap_count(c);
      dumps += check_dumps(c, times, tcohs, limit, label);

      // The dump that closes the old generation at each RECFG swap, unless the swap takes the
      // channel's first epoch
      foreach (times[k]) begin
        bit [511:0] closing = dump_at(c, times[k]);
        if (role[c] == RoleSecondary && k < 2) begin
          if (k == 0) $display("%s: restart at %0d", label, times[k]);
          else $display("%s: wipe at %0d", label, times[k]);
          continue;
        end
        if (times[k] == next_epoch(c, 1024 * start_blocks[c])) begin
          if (closing != '0) $error("%s: a dump at the first epoch %0d", label, times[k]);
          $display("%s: swap at %0d, the channel's first epoch", label, times[k]);
        end else if (closing == '0) $error("%s: no dump at the swap epoch %0d", label, times[k]);
        else if (flag(closing, FLAG_TRUNCATED))
          $display("%s: swap at %0d (block %0d sample %0d) closes %s, truncated", label,
                   times[k], times[k] / 1024, times[k] % 1024, record_name(closing));
        else
          $display("%s: swap at %0d (block %0d sample %0d) closes %s", label, times[k],
                   times[k] / 1024, times[k] % 1024, record_name(closing));
      end
    end
    $display("%s: %0d dumps and %0d swaps of descriptor 0 match the epoch arithmetic", what,
             dumps, swaps);

    // The tcoh 2 interval is cut at the case's epoch
    if (with_commands)
      foreach (role_channels[RoleTruncated][k]) begin
        bit [511:0] closing = dump_at(role_channels[RoleTruncated][k], ExactEpoch);
        if (closing == '0 || !flag(closing, FLAG_TRUNCATED))
          $error("%s: channel %0d has no truncated dump at %0d", what,
                 role_channels[RoleTruncated][k], ExactEpoch);
      end
  endfunction

  function void collect_unaddressed(bit second);
    if (second) second_records.delete();
    else first_records.delete();
    foreach (env.records[n]) begin
      int c = record_channel(env.records[n]);
      if (record_type(env.records[n]) != REC_DUMP || addressed(c)) continue;
      if (record_time(env.records[n]) >= 1024 * longint'(EndBlock - 1)) continue;
      if (second) second_records[c].push_back(env.records[n]);
      else first_records[c].push_back(env.records[n]);
    end
  endfunction

  // Dumps of the channels that no command addressed, against the run without commands
  function void compare_runs();
    int compared = 0;
    for (int c = 0; c < env.num_channels; c++) begin
      int first_count = first_records.exists(c) ? first_records[c].size() : 0;
      int second_count = second_records.exists(c) ? second_records[c].size() : 0;
      if (addressed(c)) continue;
      if (second_count != first_count || second_count == 0) begin
        $error("%s channel %0d: %0d dumps with the RECFGs, %0d without", role_name(role[c]), c,
               second_count, first_count);
        continue;
      end
      foreach (second_records[c][k]) begin
        if (!same_record(second_records[c][k], first_records[c][k]))
          $error("%s channel %0d: %s differs from the run without RECFGs (%s)", role_name(role[c]),
                 c, record_name(second_records[c][k]), record_name(first_records[c][k]));
        compared++;
      end
    end
    $display("unaddressed channels: %0d dumps identical in both runs", compared);
  endfunction

  int unsigned model_checked;
  int unsigned model_unchecked;
  int unsigned model_lost;

  task automatic body();
    string line = "roles:";
    make_plan();
    for (int c = 0; c < env.num_channels; c++)
      line = {line, $sformatf(" %0d %s,", c, role_name(role[c]))};
    $display("%s", line);
    check_case_arithmetic();

    // The run without RECFGs goes first
    model_totals(model_checked, model_unchecked, model_lost);
    one_run(0);
    env.finish();
    check_model_coverage(model_checked, model_unchecked, model_lost, "run without RECFGs");
    check_generations("run without RECFGs");
    check_run(0);
    first_starts = start_blocks;
    collect_unaddressed(0);

    env.reset_all();
    env.setup_ring(env.ring_base, env.ring_size_log2);
    model_totals(model_checked, model_unchecked, model_lost);
    one_run(1);
  endtask

  virtual function void after_finish();
    check_model_coverage(model_checked, model_unchecked, model_lost, "run with RECFGs");
    check_generations("run with RECFGs");
    if (first_starts != start_blocks) $error("start blocks differ between the runs");
    check_run(1);
    collect_unaddressed(1);
    compare_runs();
  endfunction
endclass

// Random start phases at the rate word 0x7FFF_FFFF on every channel and no RECFG. Most
// channels are placed so that a block of the run starts between 511 and 512 chips before the
// code end, some of them a few LSBs either side of the edge, and the rest anywhere.
class ppy_tb_test_epoch_last_sample_random extends ppy_tb_last_sample_test;
  localparam int FirstTarget = 6;
  localparam int LastTarget = 18;
  localparam int EdgeBlock = 16;
  localparam int EndBlock = 22;

  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  function void make_plan();
    int n = env.num_channels;
    size_plan(n, n > 8 ? 8 : n);
    for (int c = 0; c < n; c++) begin
      int draw = rng.below(10);
      int target = rng.range(FirstTarget, LastTarget);
      channel_code[c] = c % codes.size();
      plan_doppler[c] = hz_to_word(real'(rng.range(-900, 900)));
      plan_phase[c] = rng.uniform();
      plan_d1[c] = rng.range(0, 3);
      plan_d2[c] = rng.range(plan_d1[c], 31);
      plan_tcoh[c] = rng.range(1, 3);
      if (draw < 4) begin
        place(c, target, LastSampleEdge + FineStep + longint'(rng.next64() % (FarLimit -
              LastSampleEdge - FineStep)), 0);
      end else if (draw < 6) begin
        longint unsigned wanted = LastSampleEdge + 64'(rng.range(0, 5)) - 64'd4;
        place(c, EdgeBlock, wanted, exact_reference(EdgeBlock, wanted,
              1024 * longint'(trk_block(c))));
      end else if (draw < 8) begin
        place(c, target, (64'd511 << 32) + FineStep + longint'(rng.next64() % (Chip -
              FineStep)), 0);
      end else begin
        plan_chip[c] = rng.range(0, Length - 1);
        plan_fine[c] = rng.range(0, (1 << 18) - 1);
        plan_reference[c] = longint'(rng.below(1024));
      end
    end
  endfunction

  int unsigned model_checked;
  int unsigned model_unchecked;
  int unsigned model_lost;

  task automatic body();
    model_totals(model_checked, model_unchecked, model_lost);
    make_plan();
    env.set_ctrl(0, 1);
    write_last_descriptor();
    foreach (codes[k]) env.load_code(CodeSlotFirst + k, codes[k]);
    env.fe.signals.delete();
    for (int c = 0; c < env.num_channels; c++) env.fe.signals.push_back(last_signal(c));
    if (env.fe.core_time >= 1024 * StartBlock) $error("set-up ran past block %0d", StartBlock);
    for (int c = 0; c < env.num_channels; c++) begin
      reach_trk(c);
      trk_last(c);
    end
    reach(EndBlock, 0);
  endtask

  virtual function void after_finish();
    longint unsigned none[$];
    int no_tcoh[$];
    int far_total = 0;
    int channels_far = 0;
    int dumps = 0;
    check_model_coverage(model_checked, model_unchecked, model_lost, "random phases");
    check_generations("random phases");
    for (int c = 0; c < env.num_channels; c++) begin
      int blocks;
      if (!start_blocks.exists(c)) continue;
      blocks = far_blocks(c, int'(start_blocks[c]), EndBlock - 2);
      far_total += blocks;
      if (blocks > 0) channels_far++;
      expect_swaps(c, none, "random phases");
      dumps += check_dumps(c, none, no_tcoh, 1024 * longint'(EndBlock - 1), $sformatf(
                           "random phases, channel %0d", c));
    end
    $display("random phases: %0d dumps match the epoch arithmetic, %0d blocks on %0d of %0d \
channels start more than 511 chips before the code end and hold an epoch on sample 1,023", dumps,
             far_total, channels_far, env.num_channels);
    if (channels_far < env.num_channels / 4)
      $error("random phases: only %0d channels reach an epoch on sample 1,023 far from the start \
of their block", channels_far);
  endfunction
endclass

function automatic ppy_tb_test make_last_sample_test(string name, ppy_tb_env env);
  ppy_tb_test_epoch_last_sample last_sample;
  ppy_tb_test_epoch_last_sample_random last_sample_random;
  if (name == "epoch_last_sample") begin
    last_sample = new(env);
    return last_sample;
  end
  if (name == "epoch_last_sample_random") begin
    last_sample_random = new(env);
    return last_sample_random;
  end
  return null;
endfunction
