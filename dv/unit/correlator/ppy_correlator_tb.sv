// Correlator unit test against a per-sample model of the tracking arithmetic
//
// A fake channel manager, a behavioural code memory and a block source drive
// the correlator. Before every block the model runs each channel sample by
// sample as the interface specification describes it and queues the dumps,
// sync prompts, swap reports and LATCH records it expects, and the code groups
// sent to the code memory are checked sample by sample against the model's NCO.
`timescale 1ns / 1ps
module ppy_correlator_tb;
  import ppy_pkg::*;

  parameter int NUM_CHANNELS = 4;
  parameter int NUM_BLOCKS = 80;

  localparam int GEN_SAMPLES = 1055;
  localparam int BLOCK_PERIOD = NUM_CHANNELS * SLOT_CLOCKS + 80;

  // Clock and reset
  logic core_clk = 1'b0;
  logic core_rst_n = 1'b0;
  always #1 core_clk = ~core_clk;

  // DUT ports
  logic ingress_corr_block_valid;
  block_info_t ingress_corr_block;
  logic corr_ingress_read_en;
  logic corr_ingress_read_buffer;
  logic [6:0] corr_ingress_read_addr;
  logic [63:0] ingress_corr_read_data;
  logic corr_mgr_slot_read;
  channel_t corr_mgr_slot_channel;
  chan_slot_t mgr_corr_slot;
  logic corr_mgr_slot_busy;
  channel_t corr_mgr_slot_busy_channel;
  logic corr_mgr_block_valid;
  block_index_t corr_mgr_block;
  logic corr_mgr_swap_valid;
  swap_report_t corr_mgr_swap;
  logic corr_code_prime_valid;
  code_prime_t corr_code_prime;
  logic corr_code_group_valid;
  logic corr_code_group_start;
  code_group_t corr_code_group;
  logic code_corr_replica_valid;
  logic [7:0] code_corr_replica;
  logic corr_loops_dump_valid;
  logic loops_corr_dump_ready;
  dump_t corr_loops_dump;
  logic corr_sync_prompt_valid;
  epoch_prompt_t corr_sync_prompt;
  logic corr_host_record_valid;
  logic host_corr_record_ready;
  record_t corr_host_record;
  logic corr_host_block_done;
  logic [13:0] corr_host_block_clocks;

  ppy_correlator #(.NUM_CHANNELS(NUM_CHANNELS)) dut (.*);

  // Deterministic random numbers
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + rand32() % (high - low + 1);
  endfunction

  int errors = 0;
  int checks = 0;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, text);
  endtask

  // Code tables and BOC mask
  bit primary[PRIMARY_SLOT_CHIPS * 256];
  bit secondary[SECONDARY_SLOT_BITS * 768];
  logic [BOC_MASK_W-1:0] boc_mask;

  function automatic bit replica_bit(code_cfg_t cfg, logic [CHIP_W-1:0] chip,
                                     logic [FRAC_TAP_W-1:0] frac, logic [MASK33_W-1:0] mask,
                                     logic [SEC_LEN_W-1:0] sec);
    bit sub;
    int twelve;
    twelve = 12 * int'(frac);
    case (cfg.modulation)
      MOD_BOC11: sub = frac[7];
      MOD_TMBOC: sub = boc_mask[mask] ? bit'((twelve >> 8) & 1) : frac[7];
      default:   sub = 1'b0;
    endcase
    return primary[int'(cfg.code_slot)*PRIMARY_SLOT_CHIPS+int'(chip)] ^ sub ^
        (cfg.sec_wipe & (secondary[int'(cfg.sec_slot)*SECONDARY_SLOT_BITS+int'(sec)] ^ cfg.sec_polarity));
  endfunction

  // Block source: two buffers with two clocks of read latency
  logic [63:0] buffers            [2][128];
  logic [63:0] read_word;
  logic        read_issued = 1'b0;

  always @(posedge core_clk) begin
    if (corr_ingress_read_en)
      read_word <= buffers[corr_ingress_read_buffer][corr_ingress_read_addr];
    read_issued <= corr_ingress_read_en;
    if (read_issued) ingress_corr_read_data <= read_word;
  end

  // Fake channel manager, answering a slot read on the next clock
  chan_slot_t manager[NUM_CHANNELS];

  always @(posedge core_clk) begin
    if (corr_mgr_slot_read) mgr_corr_slot <= manager[corr_mgr_slot_channel];
    if (core_rst_n && corr_mgr_swap_valid) begin
      manager[corr_mgr_swap.channel].active <= manager[corr_mgr_swap.channel].shadow;
      manager[corr_mgr_swap.channel].shadow_pending <= 1'b0;
      if (corr_mgr_slot_busy_channel != corr_mgr_swap.channel || !corr_mgr_slot_busy) begin
        fail("swap report outside the busy window");
      end
    end
  end

  // Behavioural code memory with two prime sets. The group's wipe setting
  // holds from its epoch on, or for the whole group when the epoch (if any)
  // is its first sample; before the epoch the previous group's setting holds,
  // and the prime's for a slot's first group.
  code_cfg_t primed_cfg;
  code_cfg_t active_cfg;
  logic [1:0] held_wipe;
  logic [2:0] replica_valid_pipe;
  logic [2:0][7:0] replica_pipe;
  logic [7:0] group_wipe;
  logic [7:0] group_polarity;

  always @(posedge core_clk) begin
    logic [7:0] bits;
    code_cfg_t cfg;
    logic [1:0] leading_wipe;
    if (corr_code_prime_valid) primed_cfg <= corr_code_prime.cfg;
    cfg = (corr_code_group_valid && corr_code_group_start) ? primed_cfg : active_cfg;
    if (corr_code_group_valid && corr_code_group_start) active_cfg <= primed_cfg;
    leading_wipe = corr_code_group_start ? {primed_cfg.sec_wipe, primed_cfg.sec_polarity} : held_wipe;
    if (!corr_code_group.wrap_mask[7])
      leading_wipe = {corr_code_group.sec_wipe, corr_code_group.sec_polarity};
    for (int n = 0; n < 8; n++) begin
      code_cfg_t sample_cfg;
      sample_cfg = cfg;
      if (corr_code_group.wrap_mask[n]) begin
        sample_cfg.sec_wipe = corr_code_group.sec_wipe;
        sample_cfg.sec_polarity = corr_code_group.sec_polarity;
      end else begin
        {sample_cfg.sec_wipe, sample_cfg.sec_polarity} = leading_wipe;
      end
      group_wipe[n] = sample_cfg.sec_wipe;
      group_polarity[n] = sample_cfg.sec_polarity;
      bits[n] = replica_bit(
        sample_cfg,
        corr_code_group.chip[n],
        corr_code_group.frac[n],
        corr_code_group.mask_index[n],
        corr_code_group.wrap_mask[n] ? corr_code_group.sec_index_next : corr_code_group.sec_index
      );
    end
    if (corr_code_group_valid)
      held_wipe <= {corr_code_group.sec_wipe, corr_code_group.sec_polarity};
    replica_valid_pipe <= {replica_valid_pipe[1:0], corr_code_group_valid};
    replica_pipe <= {replica_pipe[1:0], bits};
    check_group();
  end

  assign code_corr_replica_valid = replica_valid_pipe[2];
  assign code_corr_replica = replica_pipe[2];

  // Model state of one channel between blocks
  typedef struct {
    bit running;
    logic [31:0] phase;
    logic [31:0] cycles;
    logic [13:0] chip;
    logic [31:0] frac;
    logic [5:0] mask;
    logic [10:0] sec;
    bit epoch_at_start;
    bit history[31];
    logic [31:0] last_freq;
    logic [31:0] last_rate;
    int sum_i[5];
    int sum_q[5];
    int period_prompt;
    logic [15:0] generation;
    logic [7:0] task_id;
    int period_count;
    bit opened;
    bit gap;
    bit first_of_gen;
    bit first_of_task;
  } chan_model_t;

  chan_model_t model[NUM_CHANNELS];

  // Expected per-sample code state of the block being processed
  logic [13:0] expect_chip[NUM_CHANNELS][GEN_SAMPLES];
  logic [7:0] expect_frac[NUM_CHANNELS][GEN_SAMPLES];
  logic [5:0] expect_mask[NUM_CHANNELS][GEN_SAMPLES];
  logic [10:0] expect_sec[NUM_CHANNELS][GEN_SAMPLES];
  bit expect_wipe[NUM_CHANNELS][GEN_SAMPLES];
  bit expect_polarity[NUM_CHANNELS][GEN_SAMPLES];
  bit expect_groups[NUM_CHANNELS];

  dump_t expect_dumps[$];
  epoch_prompt_t expect_prompts[$];
  swap_report_t expect_swaps[$];
  record_t expect_records[$];

  function automatic int level(logic [3:0] code);
    int magnitude = 2 * int'(code[2:0]) + 1;
    return code[3] ? -magnitude : magnitude;
  endfunction

  localparam int COS_TABLE[32] = '{
      16,
      15,
      14,
      12,
      10,
      8,
      5,
      2,
      -2,
      -5,
      -8,
      -10,
      -12,
      -14,
      -15,
      -16,
      -16,
      -15,
      -14,
      -12,
      -10,
      -8,
      -5,
      -2,
      2,
      5,
      8,
      10,
      12,
      14,
      15,
      16
  };
  localparam int SIN_TABLE[32] = '{
      2,
      5,
      8,
      10,
      12,
      14,
      15,
      16,
      16,
      15,
      14,
      12,
      10,
      8,
      5,
      2,
      -2,
      -5,
      -8,
      -10,
      -12,
      -14,
      -15,
      -16,
      -16,
      -15,
      -14,
      -12,
      -10,
      -8,
      -5,
      -2
  };

  // Swaps of the secondary code steps seen by the model
  int restarts_seen = 0;
  int wipe_starts_inside = 0;
  int wipe_starts_first = 0;
  int wipe_starts_edge = 0;
  int advanced_wipes = 0;

  // Block starts at the edge of the scout's reach, 512 or 511 whole chips
  // before the code end at a rate of just under half a chip a sample
  int reach_epoch_last = 0;
  int reach_no_epoch = 0;
  int reach_below_half = 0;
  int reach_short = 0;

  // One block of one channel, straight from the specification
  task automatic model_block(int c, block_index_t block, bit gap, int buffer);
    chan_slot_t slot;
    chan_model_t m;
    bit init_now;
    bit replica[GEN_SAMPLES];
    bit epoch[GEN_SAMPLES];
    logic [31:0] freq;
    logic [31:0] rate;
    int first_epoch;
    bit swap;
    bit swapped;
    logic [31:0] phase;
    logic [31:0] cycles;
    logic [13:0] chip;
    logic [31:0] frac;
    logic [5:0] mask;
    logic [10:0] sec;
    code_cfg_t code_now;
    int chips_left;
    bit below_half;

    slot = manager[c];
    m = model[c];
    expect_groups[c] = 1'b0;
    init_now = slot.enabled && slot.init_pending && slot.init_block == block;
    m.running = slot.enabled && (m.running || init_now);
    if ($test$plusargs("trace")) begin
      $display("%0t block %0h ch %0d enabled %0b init %0b/%0h running %0b", $time, block, c,
               slot.enabled, slot.init_pending, slot.init_block, m.running);
    end
    if (!m.running) begin
      model[c] = m;
      return;
    end
    if (init_now) begin
      m.phase = '0;
      m.cycles = '0;
      m.chip = slot.init_chip;
      m.frac = slot.init_code_frac;
      m.mask = slot.init_mask_index;
      m.sec = '0;
      m.epoch_at_start = 1'b0;
      foreach (m.history[j]) m.history[j] = 1'b0;
      foreach (m.sum_i[t]) begin
        m.sum_i[t] = 0;
        m.sum_q[t] = 0;
      end
      m.period_prompt = 0;
      m.generation = slot.init_generation;
      m.task_id = slot.task_id;
      m.period_count = 0;
      m.opened = 1'b0;
      m.gap = 1'b0;
      m.first_of_gen = 1'b1;
      m.first_of_task = 1'b1;
    end
    m.gap = m.gap || gap;
    freq  = slot.carrier_freq;
    rate  = slot.code_rate;

    // LATCH at the block's first sample
    if (slot.latch_pending && slot.latch_block == block) begin
      record_t record = '0;
      record.rtype = REC_LATCH;
      record.channel = 8'(c);
      record.generation = m.generation;
      record.sample_time = {block, 10'd0};
      record.payload[0+:64] = {m.cycles, m.phase};
      record.payload[64+:64] = {5'd0, m.sec, 2'd0, m.chip, m.frac};
      record.payload[128+:64] = {rate, freq};
      record.payload[192+:64] = 64'(m.period_count);
      expect_records.push_back(record);
    end

    // Code NCO and replica, samples 0 to 1054. The shadow applies at the
    // block's first epoch when its condition holds there, and its code
    // settings (secondary code, wipe, polarity) hold from that sample on.
    chip = m.chip;
    frac = m.frac;
    mask = m.mask;
    sec = m.sec;
    code_now = slot.active.code;
    chips_left = int'(code_now.code_len) - int'(chip);
    below_half = !frac[31];
    first_epoch = -1;
    swap = 1'b0;
    for (int k = 0; k < GEN_SAMPLES; k++) begin
      bit epoch_now = 1'b0;
      logic [10:0] would_be;
      if (k == 0) begin
        epoch_now = m.epoch_at_start;
        would_be  = sec;
      end else begin
        logic [32:0] sum;
        sum = {1'b0, frac} + {1'b0, rate};
        frac = sum[31:0];
        would_be = sec;
        if (sum[32]) begin
          chip = chip + 1'b1;
          mask = (mask == 6'd32) ? 6'd0 : mask + 1'b1;
          if (chip == code_now.code_len) begin
            chip = '0;
            mask = '0;
            would_be = (int'(sec) + 1 >= int'(code_now.sec_len)) ? '0 : sec + 1'b1;
            sec = would_be;
            epoch_now = 1'b1;
          end
        end
      end
      epoch[k] = epoch_now;
      if (epoch_now && first_epoch < 0 && k < SAMPLES_PER_BLOCK) begin
        first_epoch = k;
        if (slot.shadow_pending) begin
          int length = int'(slot.active.code.sec_len);
          swap = !slot.shadow_at_sec_epoch ||
              (length > 0 && (int'(would_be) + int'(slot.shadow_sec_advance)) % length == 0);
        end
        if (swap) begin
          if (slot.shadow_sec_restart || slot.shadow_at_sec_epoch) sec = '0;
          code_now = slot.shadow.code;
          if (slot.shadow_sec_restart) restarts_seen++;
          if (slot.shadow.code.sec_wipe && !slot.active.code.sec_wipe) begin
            if (k % 8 != 0) wipe_starts_inside++;
            else if (k == 0) wipe_starts_first++;
            else wipe_starts_edge++;
            if (slot.shadow_sec_advance != 0) advanced_wipes++;
          end
        end
      end
      expect_chip[c][k] = chip;
      expect_frac[c][k] = frac[31:24];
      expect_mask[c][k] = mask;
      expect_sec[c][k] = sec;
      expect_wipe[c][k] = code_now.sec_wipe;
      expect_polarity[c][k] = code_now.sec_polarity;
      replica[k] = replica_bit(code_now, chip, frac[31:24], mask, sec);
      if (k == 1024) begin
        m.chip = chip;
        m.frac = frac;
        m.mask = mask;
        m.sec = sec;
        m.epoch_at_start = epoch[k];
      end
    end
    expect_groups[c] = 1'b1;

    if (rate == 32'h7fff_ffff && !epoch[0]) begin
      if (chips_left == 512 && swap && first_epoch == SAMPLES_PER_BLOCK - 1) reach_epoch_last++;
      if (chips_left == 512 && slot.shadow_pending && first_epoch < 0) begin
        reach_no_epoch++;
        if (below_half) reach_below_half++;
      end
      if (chips_left == 511 && swap) reach_short++;
    end

    // Swap report
    if (swap) begin
      swap_report_t report;
      report.channel = channel_t'(c);
      report.generation = m.generation + 1'b1;
      report.epoch_time = {block, 10'(first_epoch)};
      report.shadow_version = slot.shadow_version;
      expect_swaps.push_back(report);
    end

    // Carrier wipe, taps and intervals
    phase   = m.phase;
    cycles  = m.cycles;
    swapped = 1'b0;
    for (int k = 0; k < SAMPLES_PER_BLOCK; k++) begin
      chan_settings_t settings;
      int d1;
      int d2;
      int wiped_i;
      int wiped_q;
      int index;
      int sample_i;
      int sample_q;
      int offsets[5];
      logic [7:0] code_byte;

      if (epoch[k]) begin
        bit swap_here = swap && !swapped;
        bit restart = 1'b1;
        settings = swapped ? slot.shadow : slot.active;
        if (!m.opened) begin
          m.opened = 1'b1;
          m.period_count = 0;
        end else begin
          bit period_last;
          epoch_prompt_t prompt;
          prompt.prompt_i = m.period_prompt;
          prompt.epoch_time = {block, 10'(k)};
          prompt.generation = m.generation;
          prompt.task_id = m.task_id;
          prompt.channel = channel_t'(c);
          expect_prompts.push_back(prompt);
          period_last = m.period_count + 1 == int'(settings.loop.tcoh_periods);
          if (period_last || swap_here) begin
            dump_t dump = '0;
            for (int t = 0; t < 5; t++) begin
              dump.sums[t].i = m.sum_i[t];
              dump.sums[t].q = m.sum_q[t];
            end
            dump.code_rate = (k == 0) ? m.last_rate : rate;
            dump.carrier_freq = (k == 0) ? m.last_freq : freq;
            dump.next_tcoh_samples = swap_here ? slot.shadow.loop.tcoh_samples :
                settings.loop.tcoh_samples;
            dump.early_spacing = settings.early_spacing;
            dump.loop = settings.loop;
            dump.carrier_ratio = settings.carrier_ratio;
            dump.code_len = settings.code.code_len;
            dump.modulation = settings.code.modulation;
            dump.flags[FLAG_FIRST_OF_GEN] = m.first_of_gen;
            dump.flags[FLAG_TRUNCATED] = swap_here && !period_last;
            dump.flags[FLAG_GAP] = m.gap;
            dump.flags[FLAG_WIPED] = settings.code.sec_wipe;
            dump.flags[FLAG_FIRST_OF_TASK] = m.first_of_task;
            dump.epoch_time = {block, 10'(k)};
            dump.generation = m.generation;
            dump.task_id = m.task_id;
            dump.channel = channel_t'(c);
            expect_dumps.push_back(dump);
            m.first_of_gen = 1'b0;
            m.first_of_task = 1'b0;
            m.gap = 1'b0;
            m.period_count = 0;
          end else begin
            m.period_count++;
            restart = 1'b0;
          end
        end
        if (restart) begin
          foreach (m.sum_i[t]) begin
            m.sum_i[t] = 0;
            m.sum_q[t] = 0;
          end
        end
        m.period_prompt = 0;
        if (swap_here) begin
          swapped = 1'b1;
          m.generation++;
          m.first_of_gen = 1'b1;
          m.period_count = 0;
        end
      end

      settings = swapped ? slot.shadow : slot.active;
      d1 = int'(settings.early_spacing);
      d2 = int'(settings.very_early_spacing);
      offsets = '{d2, d1, 0, -d1, -d2};
      code_byte = buffers[buffer][k/8][8*(k%8)+:8];
      sample_i = level(code_byte[3:0]);
      sample_q = level(code_byte[7:4]);
      index = int'(phase[31:27]);
      wiped_i = sample_i * COS_TABLE[index] + sample_q * SIN_TABLE[index];
      wiped_q = sample_q * COS_TABLE[index] - sample_i * SIN_TABLE[index];
      if (m.opened) begin
        for (int t = 0; t < 5; t++) begin
          int j = k + offsets[t];
          bit r = (j < 0) ? m.history[j+31] : replica[j];
          m.sum_i[t] += r ? -wiped_i : wiped_i;
          m.sum_q[t] += r ? -wiped_q : wiped_q;
        end
        m.period_prompt += replica[k] ? -wiped_i : wiped_i;
      end
      {cycles, phase} = {cycles, phase} + {{32{freq[31]}}, freq};
    end

    m.phase  = phase;
    m.cycles = cycles;
    for (int j = 0; j < 31; j++) m.history[j] = replica[993+j];
    m.last_freq = freq;
    m.last_rate = rate;
    model[c] = m;
  endtask

  // Code groups against the model's per-sample state, called in the clock
  // of the group by the code memory above
  int group_channel;
  int group_index;

  task automatic check_group();
    if (core_rst_n && corr_code_group_valid) begin
      int c;
      int g;
      c = corr_code_group_start ? int'(corr_mgr_slot_busy_channel) : group_channel;
      g = corr_code_group_start ? 0 : group_index;
      group_channel <= c;
      group_index   <= g + 1;
      if (!expect_groups[c]) begin
        fail($sformatf("code group for idle channel %0d", c));
      end else begin
        for (int n = 0; n < 8; n++) begin
          int k;
          logic [10:0] sec_used;
          bit wipe_wrong;
          k = 8 * g + n;
          sec_used = corr_code_group.wrap_mask[n] ? corr_code_group.sec_index_next : corr_code_group.sec_index;
          wipe_wrong = k < GEN_SAMPLES && (group_wipe[n] != expect_wipe[c][k] ||
              (group_wipe[n] && group_polarity[n] != expect_polarity[c][k]));
          if (k < GEN_SAMPLES && (corr_code_group.chip[n] != expect_chip[c][k] ||
              corr_code_group.frac[n] != expect_frac[c][k] ||
              corr_code_group.mask_index[n] != expect_mask[c][k] || sec_used != expect_sec[c][k] ||
              wipe_wrong)) begin
            fail($sformatf(
                 "channel %0d sample %0d code state chip %0d/%0d mask %0d/%0d sec %0d/%0d wipe %b%b/%b%b",
                 c,
                 k,
                 corr_code_group.chip[n],
                 expect_chip[c][k],
                 corr_code_group.mask_index[n],
                 expect_mask[c][k],
                 sec_used,
                 expect_sec[c][k],
                 group_wipe[n],
                 group_polarity[n],
                 expect_wipe[c][k],
                 expect_polarity[c][k]
                 ));
          end
        end
        checks++;
      end
    end
  endtask

  // Output monitors
  int dumps_seen = 0;
  int prompts_seen = 0;
  int swaps_seen = 0;
  int records_seen = 0;
  int truncated_seen = 0;
  int resets_done = 0;
  int edge_dumps_seen = 0;

  always @(posedge core_clk) begin
    if (core_rst_n) begin
      loops_corr_dump_ready  <= (rand32() % 4) != 0;
      host_corr_record_ready <= (rand32() % 3) != 0;
    end
    if (core_rst_n && corr_loops_dump_valid && loops_corr_dump_ready) begin
      dump_t expected;
      dumps_seen++;
      if (expect_dumps.size() == 0) begin
        fail($sformatf(
             "unexpected dump of channel %0d at %0h",
             corr_loops_dump.channel,
             corr_loops_dump.epoch_time
             ));
      end else begin
        expected = expect_dumps.pop_front();
        if (corr_loops_dump.flags[FLAG_TRUNCATED]) truncated_seen++;
        if (corr_loops_dump.epoch_time[9:0] == '0) edge_dumps_seen++;
        if (corr_loops_dump !== expected) begin
          fail($sformatf(
               "dump ch %0d t %0h: got P %0d/%0d E %0d VL %0d flags %b gen %0d, want ch %0d t %0h P %0d/%0d E %0d VL %0d flags %b gen %0d",
               corr_loops_dump.channel,
               corr_loops_dump.epoch_time,
               corr_loops_dump.sums[TAP_P].i,
               corr_loops_dump.sums[TAP_P].q,
               corr_loops_dump.sums[TAP_E].i,
               corr_loops_dump.sums[TAP_VL].i,
               corr_loops_dump.flags[4:0],
               corr_loops_dump.generation,
               expected.channel,
               expected.epoch_time,
               expected.sums[TAP_P].i,
               expected.sums[TAP_P].q,
               expected.sums[TAP_E].i,
               expected.sums[TAP_VL].i,
               expected.flags[4:0],
               expected.generation
               ));
        end
        checks++;
      end
    end
    if (core_rst_n && corr_sync_prompt_valid) begin
      prompts_seen++;
      if (expect_prompts.size() == 0) fail("unexpected sync prompt");
      else begin
        epoch_prompt_t expected;
        expected = expect_prompts.pop_front();
        if (corr_sync_prompt !== expected) begin
          fail($sformatf(
               "prompt ch %0d t %0h got %0d, want ch %0d t %0h %0d",
               corr_sync_prompt.channel,
               corr_sync_prompt.epoch_time,
               corr_sync_prompt.prompt_i,
               expected.channel,
               expected.epoch_time,
               expected.prompt_i
               ));
        end
        checks++;
      end
    end
    if (core_rst_n && corr_mgr_swap_valid) begin
      swaps_seen++;
      if (expect_swaps.size() == 0) fail("unexpected swap report");
      else begin
        swap_report_t expected;
        expected = expect_swaps.pop_front();
        if (corr_mgr_swap !== expected) begin
          fail($sformatf(
               "swap got ch %0d t %0h gen %0d version %0d, want ch %0d t %0h gen %0d version %0d",
               corr_mgr_swap.channel,
               corr_mgr_swap.epoch_time,
               corr_mgr_swap.generation,
               corr_mgr_swap.shadow_version,
               expected.channel,
               expected.epoch_time,
               expected.generation,
               expected.shadow_version
               ));
        end
        checks++;
      end
    end
    if (core_rst_n && corr_host_record_valid && host_corr_record_ready) begin
      records_seen++;
      if (expect_records.size() == 0) fail("unexpected LATCH record");
      else begin
        record_t expected;
        expected = expect_records.pop_front();
        if (corr_host_record !== expected)
          fail($sformatf("LATCH record of channel %0d differs", expected.channel));
        checks++;
      end
    end
  end

  // Block clocks against the budget
  int max_block_clocks = 0;

  always @(posedge core_clk) begin
    if (core_rst_n && corr_host_block_done) begin
      if (int'(corr_host_block_clocks) > max_block_clocks)
        max_block_clocks = int'(corr_host_block_clocks);
      if (corr_host_block_clocks > 14'(BLOCK_BUDGET_CLOCKS)) fail("block over budget");
    end
  end

  // Channel programme. A TRK names its start block at once, but the running
  // task keeps its settings and words until the slot of that block.
  typedef struct {
    bit valid;
    block_index_t block;
    chan_settings_t settings;
    logic [31:0] carrier_freq;
    logic [31:0] code_rate;
  } start_plan_t;

  start_plan_t plans[NUM_CHANNELS];

  // Secondary code synchronization of each channel, as the manager runs it:
  // restart written, syncing, wipe written
  typedef enum {
    SYNC_NONE,
    SYNC_RESTART,
    SYNC_RUNNING,
    SYNC_WIPE
  } sync_step_e;

  sync_step_e sync_step[NUM_CHANNELS];
  int sync_wait[NUM_CHANNELS];

  task automatic write_shadow(int c, chan_settings_t settings, bit at_sec_epoch, bit restart,
                              logic [10:0] advance);
    manager[c].shadow = settings;
    manager[c].shadow_pending = 1'b1;
    manager[c].shadow_at_sec_epoch = at_sec_epoch;
    manager[c].shadow_sec_restart = restart;
    manager[c].shadow_sec_advance = advance;
    manager[c].shadow_version = manager[c].shadow_version + 1'b1;
  endtask

  // Restart on a new secondary code, then after a few blocks the wipe with
  // an advance, as a sync result would give it
  task automatic program_sync(int c);
    case (sync_step[c])
      SYNC_NONE: begin
        if ((rand32() % 30) == 0) begin
          chan_settings_t settings = manager[c].active;
          settings.code.sec_slot = 10'(rand_range(0, 767));
          settings.code.sec_len = 11'((rand32() % 4 == 0) ? rand_range(2, 60) : rand_range(2, 6));
          settings.code.sec_wipe = 1'b0;
          settings.code.sec_polarity = 1'b0;
          write_shadow(c, settings, 1'b0, 1'b1, '0);
          sync_step[c] = SYNC_RESTART;
        end
      end
      SYNC_RESTART: begin
        if (!manager[c].shadow_pending) begin
          sync_step[c] = SYNC_RUNNING;
          sync_wait[c] = rand_range(0, 4);
        end
      end
      SYNC_RUNNING: begin
        if (!manager[c].shadow_pending && sync_wait[c]-- <= 0) begin
          chan_settings_t settings = random_settings(manager[c].active);
          settings.code.sec_wipe = 1'b1;
          settings.code.sec_polarity = rand32() % 2;
          write_shadow(c, settings, 1'b1, 1'b0, 11'(rand_range(
                       0, int'(manager[c].active.code.sec_len) - 1)));
          sync_step[c] = SYNC_WIPE;
        end
      end
      default: begin
        if (!manager[c].shadow_pending) sync_step[c] = SYNC_NONE;
      end
    endcase
  endtask

  function automatic chan_settings_t random_settings(chan_settings_t base);
    chan_settings_t settings = base;
    int d1 = rand_range(0, 31);
    int d2 = rand_range(d1, 31);
    settings.early_spacing = 5'(d1);
    settings.very_early_spacing = 5'(d2);
    settings.loop.tcoh_periods = 8'(rand_range(1, 3));
    settings.loop.pll_bw = 8'(rand32());
    settings.loop.fll_bw = 8'(rand32());
    settings.loop.dll_bw = 8'(rand32());
    settings.loop.tcoh_samples = 23'(rand32());
    return settings;
  endfunction

  task automatic start_channel(int c, block_index_t block);
    chan_settings_t settings = '0;
    int len = rand_range(40, 400);
    // A third of the channels run at exactly 2,048 samples a code period with
    // the first epoch on the first sample of the next block, so epochs keep
    // landing on block edges.
    bit aligned = (rand32() % 3) == 0;
    int period = aligned ? 2048 : rand_range(1100, 4000);
    longint unsigned to_epoch = (longint'(len) << 31) - (longint'(len) << 20);
    longint unsigned chips_to_epoch = (to_epoch + 64'hffff_ffff) >> 32;
    settings.code.code_len = 14'(len);
    settings.code.code_slot = 8'(rand_range(0, 255));
    settings.code.modulation = modulation_e'(rand_range(0, 2));
    settings.code.sec_slot = 10'(rand_range(0, 767));
    settings.code.sec_wipe = rand32() % 2;
    settings.code.sec_len = 11'(rand_range(settings.code.sec_wipe ? 2 : 0, 25));
    settings.code.sec_polarity = rand32() % 2;
    settings.carrier_ratio = rand32();
    plans[c].valid = 1'b1;
    plans[c].block = block;
    plans[c].settings = random_settings(settings);
    plans[c].code_rate = 32'((longint'(len) << 32) / period);
    plans[c].carrier_freq = 32'(int'(rand_range(0, 200_000_000)) - 100_000_000);
    manager[c].enabled = 1'b1;
    manager[c].init_pending = 1'b1;
    manager[c].init_block = block;
    if (aligned) begin
      manager[c].init_chip = 14'(len - int'(chips_to_epoch));
      manager[c].init_code_frac = 32'((chips_to_epoch << 32) - to_epoch);
    end else begin
      manager[c].init_chip = 14'(rand_range(0, len - 1));
      manager[c].init_code_frac = rand32();
    end
    manager[c].init_mask_index = 6'(int'(manager[c].init_chip) % 33);
    manager[c].init_generation = 16'(rand32());
    sync_step[c] = SYNC_NONE;
  endtask

  // A channel at 2^31 - 1, just under half a chip a sample, placed so that
  // a block a few blocks after its start begins 512 or 511 whole chips before
  // the code end. The four kinds, by channel:
  //   0: 1,023 chips, 512 left and a fraction just below 3/4, epoch on
  //      sample 1,023
  //   1: 1,024 chips, 512 left and the fraction at the threshold of sample
  //      1,023 plus a few blocks' drift, so the epoch moves to the next block
  //      on a later block start at the same chip
  //   2: 600 to 2,048 chips, 512 left and a fraction below one half, or one
  //      below the threshold, with the epoch past the block
  //   3: 600 to 2,048 chips, 511 left, any fraction
  task automatic start_reach_channel(int c, block_index_t block);
    localparam longint unsigned REACH_RATE = 64'h7fff_ffff;
    localparam longint unsigned THRESHOLD = (64'd512 << 32) - 1023 * REACH_RATE;
    chan_settings_t settings = '0;
    int len;
    int chips_left;
    longint unsigned frac;
    longint unsigned period;
    longint unsigned target;
    longint unsigned drift;
    longint unsigned start;
    int lead = rand_range(2, 5);
    case (c % 4)
      0: begin
        len = 1023;
        chips_left = 512;
        frac = 64'hc000_0000 - rand_range(1, 1 << 24);
      end
      1: begin
        len = 1024;
        chips_left = 512;
        frac = THRESHOLD + 2048 * rand_range(0, 3);
      end
      2: begin
        len = rand_range(600, 2048);
        chips_left = 512;
        frac = (rand32() % 2) ? THRESHOLD - 1 : rand_range(1024, 32'h8000_0000);
      end
      default: begin
        len = rand_range(600, 2048);
        chips_left = 511;
        frac = rand32();
      end
    endcase

    // Back from the target block start to the start block
    period = longint'(len) << 32;
    target = (longint'(len - chips_left) << 32) + frac;
    drift = longint'(lead) * SAMPLES_PER_BLOCK * REACH_RATE % period;
    start = (target + period - drift) % period;

    settings.code.code_len = 14'(len);
    settings.code.code_slot = 8'(rand_range(0, 255));
    settings.code.modulation = modulation_e'(rand_range(0, 2));
    settings.code.sec_slot = 10'(rand_range(0, 767));
    settings.code.sec_wipe = rand32() % 2;
    settings.code.sec_len = 11'(rand_range(settings.code.sec_wipe ? 2 : 0, 25));
    settings.code.sec_polarity = rand32() % 2;
    settings.carrier_ratio = rand32();
    plans[c].valid = 1'b1;
    plans[c].block = block;
    plans[c].settings = random_settings(settings);
    plans[c].code_rate = 32'(REACH_RATE);
    plans[c].carrier_freq = 32'(int'(rand_range(0, 200_000_000)) - 100_000_000);
    manager[c].enabled = 1'b1;
    manager[c].init_pending = 1'b1;
    manager[c].init_block = block;
    manager[c].init_chip = 14'(start >> 32);
    manager[c].init_code_frac = 32'(start);
    manager[c].init_mask_index = 6'(int'(manager[c].init_chip) % 33);
    manager[c].init_generation = 16'(rand32());
    sync_step[c] = SYNC_NONE;
  endtask

  task automatic apply_start(int c, block_index_t block);
    if (plans[c].valid && plans[c].block == block) begin
      plans[c].valid = 1'b0;
      manager[c].active = plans[c].settings;
      manager[c].carrier_freq = plans[c].carrier_freq;
      manager[c].code_rate = plans[c].code_rate;
      manager[c].task_id = manager[c].task_id + 1'b1;
      manager[c].shadow_pending = 1'b0;
      sync_step[c] = SYNC_NONE;
    end
  endtask

  initial begin
    block_index_t block;
    int buffer;
    int seed;
    int reset_block;
    int blocks;
    bit restart;
    bit reach;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("reset_block=%d", reset_block)) reset_block = -1;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = NUM_BLOCKS;
    reach = $test$plusargs("reach");
    rng_state = rng_state ^ seed;
    ingress_corr_block_valid = 1'b0;
    ingress_corr_block = '0;
    loops_corr_dump_ready = 1'b1;
    host_corr_record_ready = 1'b1;
    foreach (primary[j]) primary[j] = rand32() % 2;
    foreach (secondary[j]) secondary[j] = rand32() % 2;
    boc_mask = {1'b0, rand32()};
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      manager[c] = '0;
      model[c].running = 1'b0;
      expect_groups[c] = 1'b0;
      plans[c].valid = 1'b0;
      sync_step[c] = SYNC_NONE;
    end

    repeat (5) @(posedge core_clk);
    core_rst_n <= 1'b1;
    repeat (5) @(posedge core_clk);

    block   = block_index_t'(rand_range(0, 1000));
    restart = 1'b1;
    for (int b = 0; b < blocks; b++) begin
      bit gap;
      // Commands between blocks, while no slot is busy
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        manager[c].init_pending = manager[c].init_pending && manager[c].init_block >= block;
        // Reach channels always hold a shadow with the code-epoch condition, so
        // every epoch they meet is a swap, and keep their rate
        if (reach) begin
          if (restart || (rand32() % 12) == 0)
            start_reach_channel(c, block + block_index_t'(rand_range(0, 2)));
          apply_start(c, block);
          if (!plans[c].valid && !manager[c].shadow_pending)
            write_shadow(c, random_settings(manager[c].active), 1'b0, 1'b0, '0);
          manager[c].latch_pending = (rand32() % 8) == 0;
          manager[c].latch_block   = block;
          manager[c].carrier_freq += 32'(int'(rand_range(0, 2000)) - 1000);
          continue;
        end
        if (restart || (rand32() % 97) == 0)
          start_channel(c, block + block_index_t'(rand_range(0, 2)));
        if (manager[c].enabled && (rand32() % 200) == 0) begin
          manager[c].enabled = 1'b0;
          plans[c].valid = 1'b0;
        end
        if (!manager[c].enabled && (rand32() % 10) == 0) start_channel(c, block + 1);
        apply_start(c, block);
        // A RECFG replaces a pending one but never a pending sync step
        if (manager[c].enabled && !plans[c].valid && !$test$plusargs("no_sync")) program_sync(c);
        if (manager[c].enabled && (sync_step[c] == SYNC_NONE || sync_step[c] == SYNC_RUNNING) &&
            (rand32() % 6) == 0) begin
          write_shadow(c, random_settings(manager[c].active),
                       manager[c].active.code.sec_wipe && (rand32() % 2), 1'b0, '0);
        end
        manager[c].latch_pending = (rand32() % 8) == 0;
        manager[c].latch_block = block;
        // Loop updates move the words between blocks
        manager[c].carrier_freq = manager[c].carrier_freq + 32'(int'(rand_range(0, 2000)) - 1000);
        manager[c].code_rate = manager[c].code_rate + 32'(int'(rand_range(0, 200)) - 100);
      end

      restart = 1'b0;
      buffer  = b % 2;
      foreach (buffers[buffer][w]) buffers[buffer][w] = {rand32(), rand32()};
      gap = (rand32() % 25) == 0;
      for (int c = 0; c < NUM_CHANNELS; c++) model_block(c, block, gap, buffer);

      // After a core reset the block arrives in the clock that releases it
      @(posedge core_clk);
      core_rst_n <= 1'b1;
      ingress_corr_block_valid <= 1'b1;
      ingress_corr_block <= '{gap: gap, buffer: 1'(buffer), index: block};
      @(posedge core_clk);
      ingress_corr_block_valid <= 1'b0;

      // Core reset in mid-block, and the next block in the first clock after it
      if (b == reset_block) begin
        repeat (BLOCK_PERIOD / 3) @(posedge core_clk);
        core_rst_n <= 1'b0;
        repeat (3) @(posedge core_clk);
        expect_dumps.delete();
        expect_prompts.delete();
        expect_swaps.delete();
        expect_records.delete();
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          manager[c].enabled = 1'b0;
          manager[c].init_pending = 1'b0;
          manager[c].shadow_pending = 1'b0;
          plans[c].valid = 1'b0;
          model[c].running = 1'b0;
          expect_groups[c] = 1'b0;
        end
        resets_done++;
        block   = '0;
        restart = 1'b1;
        continue;
      end
      repeat (BLOCK_PERIOD) @(posedge core_clk);
      block++;
    end
    repeat (200) @(posedge core_clk);

    if (expect_dumps.size() != 0) fail($sformatf("%0d dumps never came", expect_dumps.size()));
    if (expect_prompts.size() != 0)
      fail($sformatf("%0d prompts never came", expect_prompts.size()));
    if (expect_swaps.size() != 0) fail($sformatf("%0d swaps never came", expect_swaps.size()));
    if (expect_records.size() != 0)
      fail($sformatf("%0d records never came", expect_records.size()));
    if (reset_block >= 0 && resets_done == 0) fail("core reset never applied");
    if (reach && (reach_epoch_last == 0 || reach_below_half == 0 ||
                  reach_no_epoch == reach_below_half || reach_short == 0))
      fail($sformatf(
           "reach blocks too thin: %0d epochs on sample 1023, %0d armed without an epoch (%0d below one half), %0d at 511 chips",
           reach_epoch_last,
           reach_no_epoch,
           reach_below_half,
           reach_short
           ));
    if (!reach && (restarts_seen == 0 || wipe_starts_inside == 0 || advanced_wipes == 0))
      fail($sformatf(
           "sync steps too thin: %0d restarts, %0d wipes starting inside a group, %0d with an advance",
           restarts_seen,
           wipe_starts_inside,
           advanced_wipes
           ));
    if (dumps_seen == 0 || swaps_seen == 0 || records_seen == 0 || truncated_seen == 0 ||
        edge_dumps_seen == 0) begin
      fail($sformatf(
           "stimulus too thin: %0d dumps, %0d truncated, %0d on a block edge, %0d swaps, %0d records",
           dumps_seen,
           truncated_seen,
           edge_dumps_seen,
           swaps_seen,
           records_seen
           ));
    end
    $display("correlator: %0d channels, %0d blocks, %0d dumps (%0d truncated, %0d on a block edge)",
             NUM_CHANNELS, blocks, dumps_seen, truncated_seen, edge_dumps_seen);
    $display("correlator: %0d prompts, %0d swaps, %0d latch records, longest block %0d clocks",
             prompts_seen, swaps_seen, records_seen, max_block_clocks);
    if (!reach)
      $display(
          "correlator: %0d restarts, wipes starting inside a group %0d, at a group edge %0d, on a block's first sample %0d, %0d with an advance",
          restarts_seen,
          wipe_starts_inside,
          wipe_starts_edge,
          wipe_starts_first,
          advanced_wipes
      );
    else
      $display(
          "correlator: at 512 chips to go %0d swaps on sample 1023 and %0d armed blocks without an epoch (%0d below one half), %0d swaps at 511",
          reach_epoch_last,
          reach_no_epoch,
          reach_below_half,
          reach_short
      );
    $display("correlator: %0d passed, %0d failed", (checks > errors) ? checks - errors : 0, errors);
    $finish;
  end

endmodule
