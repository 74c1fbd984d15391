// Unit test of the code memory against a per-sample computation of the replica
module ppy_code_mem_tb;
  import ppy_pkg::*;

  // A group is driven after one edge and sampled at the next.
  localparam int REPLICA_EDGES = CODE_LATENCY + 1;
  localparam int GROUPS_PER_SLOT = 132;
  localparam int SLOT_PERIOD = SLOT_CLOCKS;
  localparam int WORDS_PER_SLOT = PRIMARY_SLOT_CHIPS / WORD_W;
  localparam int SEC_WORDS_PER_SLOT = SECONDARY_SLOT_BITS / WORD_W;

  // Background writes go only to these regions, which tracked codes avoid
  // until the scratch case reads them back.
  localparam int SCRATCH_SLOT = 250;
  localparam int SCRATCH_WORD = SCRATCH_SLOT * WORDS_PER_SLOT;
  localparam int SCRATCH_SEC_SLOT = 736;
  localparam int SCRATCH_SEC_WORD = SCRATCH_SEC_SLOT * SEC_WORDS_PER_SLOT;
  localparam int ADDR_SPACE_WORDS = 1 << PRIMARY_ADDR_W;

  localparam int MAX_HOST_WAIT = 16;

  // DUT ports
  logic                               core_clk = 1'b0;
  logic                               core_rst_n = 1'b1;
  logic        [      BOC_MASK_W-1:0] host_code_boc_mask = '0;
  logic                               corr_code_prime_valid = 1'b0;
  code_prime_t                        corr_code_prime = '0;
  logic                               corr_code_group_valid = 1'b0;
  logic                               corr_code_group_start = 1'b0;
  code_group_t                        corr_code_group = '0;
  logic                               code_corr_replica_valid;
  logic        [SAMPLES_PER_WORD-1:0] code_corr_replica;
  logic                               sync_code_read_valid = 1'b0;
  logic                               code_sync_read_ready;
  logic        [SECONDARY_ADDR_W-1:0] sync_code_read_addr = '0;
  logic                               code_sync_read_data_valid;
  logic        [          WORD_W-1:0] code_sync_read_data;
  logic                               host_code_write_valid = 1'b0;
  logic                               code_host_write_ready;
  code_write_t                        host_code_write = '0;

  always #1 core_clk = !core_clk;

  // Reset falls after time 0 so that the asynchronous reset sees an edge.
  initial #0.5 core_rst_n = 1'b0;

  ppy_code_mem u_dut (
      .core_clk                 (core_clk),
      .core_rst_n               (core_rst_n),
      .host_code_boc_mask       (host_code_boc_mask),
      .corr_code_prime_valid    (corr_code_prime_valid),
      .corr_code_prime          (corr_code_prime),
      .corr_code_group_valid    (corr_code_group_valid),
      .corr_code_group_start    (corr_code_group_start),
      .corr_code_group          (corr_code_group),
      .code_corr_replica_valid  (code_corr_replica_valid),
      .code_corr_replica        (code_corr_replica),
      .sync_code_read_valid     (sync_code_read_valid),
      .code_sync_read_ready     (code_sync_read_ready),
      .sync_code_read_addr      (sync_code_read_addr),
      .code_sync_read_data_valid(code_sync_read_data_valid),
      .code_sync_read_data      (code_sync_read_data),
      .host_code_write_valid    (host_code_write_valid),
      .code_host_write_ready    (code_host_write_ready),
      .host_code_write          (host_code_write)
  );

  // Reference tables, updated when the DUT accepts a write
  logic [WORD_W-1:0] primary_model[PRIMARY_WORDS];
  logic [WORD_W-1:0] secondary_model[SECONDARY_WORDS];

  longint cycle = 0;
  always @(negedge core_clk) cycle++;

  // Case bookkeeping
  string case_names[$];
  int case_errors[$];
  int case_checks[$];
  int current_case = -1;

  function automatic void begin_case(string name);
    case_names.push_back(name);
    case_errors.push_back(0);
    case_checks.push_back(0);
    current_case = case_names.size() - 1;
  endfunction

  function automatic void fail(string message);
    case_errors[current_case]++;
    if (case_errors[current_case] <= 8) begin
      $display("FAIL [%s] cycle %0d: %s", case_names[current_case], cycle, message);
    end
  endfunction

  function automatic void pass_check();
    case_checks[current_case]++;
  endfunction

  // Coverage of the situations the cases must reach
  int wrap_position_count[SAMPLES_PER_WORD];
  int sec_wrap_count = 0;
  int sec_crossing_count = 0;
  int primary_crossing_count = 0;
  int min_lead_count = 0;
  int prime_at_start_count = 0;
  int tmboc_masked_count = 0;
  int modulation_count[3];
  int swap_position_count[SAMPLES_PER_WORD];
  int wipe_start_count = 0;
  int wipe_stop_count = 0;
  int swap_first_group_count = 0;
  int host_wait_max = 0;

  // Expected replicas
  typedef struct {
    longint due;
    logic [SAMPLES_PER_WORD-1:0] bits;
  } replica_expect_t;

  replica_expect_t replica_queue[$];

  always @(posedge core_clk) begin
    if (core_rst_n && current_case >= 0) begin
      if (code_corr_replica_valid) begin
        if (replica_queue.size() == 0) begin
          fail("replica without a group");
        end else begin
          replica_expect_t expected;
          expected = replica_queue.pop_front();
          if (expected.due != cycle) begin
            fail($sformatf("replica due at %0d", expected.due));
          end else if (code_corr_replica !== expected.bits) begin
            fail($sformatf("replica %b, expected %b", code_corr_replica, expected.bits));
          end else begin
            pass_check();
          end
        end
      end else if (replica_queue.size() != 0 && replica_queue[0].due <= cycle) begin
        fail("replica missing");
        void'(replica_queue.pop_front());
      end
    end
  end

  // Reference replica of one sample
  function automatic logic primary_bit(int unsigned slot, int unsigned chip);
    int unsigned word = slot * WORDS_PER_SLOT + chip / WORD_W;
    return primary_model[word][chip%WORD_W];
  endfunction

  function automatic logic secondary_bit(int unsigned slot, int unsigned index);
    int unsigned word = slot * SEC_WORDS_PER_SLOT + index / WORD_W;
    return secondary_model[word][index%WORD_W];
  endfunction

  function automatic logic subcarrier_bit(modulation_e modulation, logic [31:0] frac,
                                          int unsigned mask_index);
    int unsigned twelve_f = 12 * int'(frac[31:24]);
    case (modulation)
      MOD_BOC11: return frac[31];
      MOD_TMBOC: return host_code_boc_mask[mask_index] ? 1'((twelve_f >> 8) & 1) : frac[31];
      default:   return 1'b0;
    endcase
  endfunction

  // One channel slot: code settings and the code NCO of its next sample. A
  // slot may carry a swap that restarts the secondary index at a code epoch
  // and changes the secondary code, its wipe and its polarity from that
  // epoch sample on.
  class code_slot;
    int unsigned len;
    int unsigned code_slot_index;
    modulation_e modulation;
    bit wipe;
    bit polarity;
    int unsigned sec_len;
    int unsigned sec_slot;
    bit [31:0] rate;
    int unsigned chip;
    bit [31:0] frac;
    int unsigned mask;
    int unsigned sec;
    int unsigned prior_sec;
    bit epoch;
    int groups;
    bit gaps;
    int emitted;
    int sample;

    // Settings before the slot's first epoch, for the prime
    bit opening_wipe;
    bit opening_polarity;
    int unsigned opening_sec_len;
    int unsigned opening_sec_slot;

    // Pending swap
    bit swap_armed;
    int unsigned swap_sec_len;
    int unsigned swap_sec_slot;
    bit swap_wipe;
    bit swap_polarity;
    int swap_sample;

    function void step();
      bit [32:0] sum;
      sum = {1'b0, frac} + {1'b0, rate};
      frac = sum[31:0];
      prior_sec = sec;
      epoch = 1'b0;
      sample ++;
      if (sum[32]) begin
        chip++;
        mask = (mask + 1) % 33;
        if (chip == len) begin
          chip  = 0;
          epoch = 1'b1;
          mask  = 0;
          if (swap_armed) begin
            swap_armed  = 1'b0;
            swap_sample = sample;
            if (wipe != swap_wipe) begin
              if (swap_wipe) wipe_start_count++;
              else wipe_stop_count++;
            end
            sec = 0;
            sec_len = swap_sec_len;
            sec_slot = swap_sec_slot;
            wipe = swap_wipe;
            polarity = swap_polarity;
          end else if (sec_len != 0) begin
            sec = (sec + 1) % sec_len;
          end
        end
      end
    endfunction

    // The state before sample 0 is drawn, so that sample 0 may be an epoch.
    function void start(int unsigned start_chip, int unsigned start_sec);
      chip = start_chip;
      frac = $urandom;
      mask = start_chip % 33;
      sec = start_sec;
      epoch = 1'b0;
      sample = -1;
      swap_sample = -1;
      opening_wipe = wipe;
      opening_polarity = polarity;
      opening_sec_len = sec_len;
      opening_sec_slot = sec_slot;
      step();
      emitted = 0;
    endfunction

    function code_prime_t prime();
      code_prime_t value;
      value                  = '0;
      value.chip             = CHIP_W'(chip);
      value.sec_index        = (swap_sample == 0) ? SEC_LEN_W'(prior_sec) : SEC_LEN_W'(sec);
      value.cfg.code_slot    = CODE_SLOT_W'(code_slot_index);
      value.cfg.code_len     = CHIP_W'(len);
      value.cfg.modulation   = modulation;
      value.cfg.sec_slot     = SEC_SLOT_W'(opening_sec_slot);
      value.cfg.sec_len      = SEC_LEN_W'(opening_sec_len);
      value.cfg.sec_wipe     = opening_wipe;
      value.cfg.sec_polarity = opening_polarity;
      return value;
    endfunction

    function void next_group(output code_group_t group, output logic [SAMPLES_PER_WORD-1:0] bits);
      bit seen_epoch = 1'b0;
      int unsigned first_word = chip / WORD_W;
      group                = '0;
      group.sec_index      = SEC_LEN_W'(sec);
      group.sec_index_next = SEC_LEN_W'(sec);
      for (int n = 0; n < SAMPLES_PER_WORD; n++) begin
        logic sec_term;
        if (epoch && !seen_epoch) begin
          wrap_position_count[n]++;
          if (sample == swap_sample) begin
            swap_position_count[n]++;
            if (emitted == 0) swap_first_group_count++;
          end
          group.sec_index_next = SEC_LEN_W'(sec);
          if (wipe) begin
            if (sec == 0) sec_wrap_count++;
            else if (sec % WORD_W == 0) sec_crossing_count++;
          end
          if (n == 0) group.sec_index = SEC_LEN_W'(prior_sec);
        end
        if (!epoch && !seen_epoch) group.sec_index = SEC_LEN_W'(sec);
        seen_epoch = seen_epoch || epoch;
        group.wrap_mask[n] = seen_epoch;
        group.chip[n] = CHIP_W'(chip);
        group.frac[n] = frac[31:24];
        group.mask_index[n] = MASK33_W'(mask);
        if (modulation == MOD_TMBOC && host_code_boc_mask[mask]) tmboc_masked_count++;
        sec_term = wipe && (secondary_bit(sec_slot, sec) ^ polarity);
        bits[n] = primary_bit(code_slot_index, chip) ^ subcarrier_bit(modulation, frac, mask) ^
            sec_term;
        group.sec_wipe = wipe;
        group.sec_polarity = polarity;
        step();
      end
      if (chip / WORD_W != first_word) primary_crossing_count++;
      emitted++;
    endfunction
  endclass

  // Random slot settings
  function automatic int unsigned pick_rate(int kind);
    case (kind)
      0: return 32'h4000_0000 + $urandom_range(0, 32'h0020_0000) - 32'h0010_0000;
      1: return 32'd107374182 + $urandom_range(0, 32'h0002_0000);
      2: return $urandom_range(1, 32'h7fff_ffff);
      default: return 32'h7fff_ffff - $urandom_range(0, 32'h0100_0000);
    endcase
  endfunction

  function automatic code_slot make_slot(int unsigned len, int rate_kind, bit near_wrap,
                                         int unsigned sec_len_choice, int scratch);
    code_slot slot = new();
    int unsigned slot_limit;
    int unsigned chips_in_slot;
    int unsigned start_chip;
    int unsigned start_sec;

    slot.len = len;
    slot.rate = pick_rate(rate_kind);
    slot.modulation = modulation_e'($urandom_range(0, 2));
    modulation_count[slot.modulation]++;
    slot.groups = GROUPS_PER_SLOT;
    slot.gaps   = 1'b0;

    // Primary placement
    if (scratch != 0) begin
      slot_limit = (ADDR_SPACE_WORDS * WORD_W - len) / PRIMARY_SLOT_CHIPS;
      slot.code_slot_index = $urandom_range(SCRATCH_SLOT, slot_limit);
    end else begin
      slot_limit = (SCRATCH_SLOT * PRIMARY_SLOT_CHIPS - len) / PRIMARY_SLOT_CHIPS;
      slot.code_slot_index = $urandom_range(0, slot_limit);
    end

    // Secondary code, wiped on codes that wrap at most once a group
    slot.wipe = (len >= 4) && ($urandom_range(0, 3) != 0);
    slot.polarity = 1'($urandom);
    slot.sec_len = sec_len_choice;
    if (scratch != 0) begin
      slot_limit = (SECONDARY_WORDS * WORD_W - slot.sec_len) / SECONDARY_SLOT_BITS;
      slot.sec_slot = $urandom_range(SCRATCH_SEC_SLOT, slot_limit);
    end else begin
      slot_limit = (SCRATCH_SEC_WORD * WORD_W - slot.sec_len) / SECONDARY_SLOT_BITS;
      slot.sec_slot = $urandom_range(0, slot_limit);
    end

    // Swap at the slot's first epoch. A restart may move to another
    // secondary code and leaves it unwiped, the other swaps keep the code
    // and may start or stop the wipe or flip the polarity.
    slot.swap_armed = (len >= 4) && ($urandom_range(0, 99) < swap_percent);
    slot.swap_sec_len = slot.sec_len;
    slot.swap_sec_slot = slot.sec_slot;
    slot.swap_wipe = 1'($urandom);
    slot.swap_polarity = 1'($urandom);
    if (slot.swap_armed && $urandom_range(0, 2) == 0) begin
      slot.swap_sec_len = pick_sec_len();
      slot_limit = (SCRATCH_SEC_WORD * WORD_W - slot.swap_sec_len) / SECONDARY_SLOT_BITS;
      slot.swap_sec_slot = $urandom_range(0, slot_limit);
      slot.swap_wipe = 1'b0;
    end else if (slot.swap_armed && $urandom_range(0, 1) == 0) begin
      slot.wipe = 1'b0;
      slot.swap_wipe = 1'b1;
    end

    // Start phase, often placed so that the code wraps inside the slot
    chips_in_slot = int'((longint'(slot.rate) * (GROUPS_PER_SLOT * SAMPLES_PER_WORD)) >> 32);
    if (near_wrap && chips_in_slot < len && $urandom_range(0, 4) == 0) begin
      start_chip = len - 1;
    end else if (near_wrap && chips_in_slot < len) begin
      start_chip = len - 1 - $urandom_range(0, chips_in_slot);
    end else begin
      start_chip = $urandom_range(0, len - 1);
    end
    case ($urandom_range(
        0, 3
    ))
      0: start_sec = slot.sec_len - 1;
      1: start_sec = (slot.sec_len > WORD_W) ? WORD_W - 1 : 0;
      default: start_sec = $urandom_range(0, slot.sec_len - 1);
    endcase
    slot.start(start_chip, start_sec);
    return slot;
  endfunction

  function automatic int unsigned pick_sec_len();
    int unsigned lengths[10] = '{2, 20, 25, 64, 65, 100, 128, 129, 1023, MAX_SEC_LEN};
    if ($urandom_range(0, 3) == 0) return $urandom_range(2, MAX_SEC_LEN);
    return lengths[$urandom_range(0, 9)];
  endfunction

  function automatic int unsigned pick_len();
    int unsigned lengths[16] = '{
        10230,
        4092,
        1023,
        5115,
        2046,
        511,
        767,
        64,
        65,
        127,
        128,
        129,
        130,
        131,
        4,
        MAX_CODE_LEN
    };
    if ($urandom_range(0, 2) == 0) return $urandom_range(4, MAX_CODE_LEN);
    return lengths[$urandom_range(0, 15)];
  endfunction

  // Slot player: primes, groups and an optional core reset
  int swap_percent = 0;
  int lead_mode = 0;
  int idle_max = 4;
  longint reset_at = -1;
  bit reset_done = 1'b0;

  task automatic play(code_slot slots[$], int first_start = 40);
    longint start_cycle[$];
    longint prime_cycle[$];
    longint t;
    longint last_cycle;
    int prime_next = 0;
    int group_slot = -1;
    int gap_left = 0;

    // Schedule
    t = cycle + first_start;
    foreach (slots[n]) begin
      int span = slots[n].groups + (slots[n].gaps ? slots[n].groups / 4 : 0);
      int lead;
      start_cycle.push_back(t);
      if (lead_mode == 0 || $urandom_range(0, 2) != 0) lead = PRIME_LEAD_CLOCKS;
      else if (n == 0) lead = $urandom_range(PRIME_LEAD_CLOCKS, 30);
      else if ($urandom_range(0, 1) == 0) lead = int'(t - start_cycle[n-1]);
      else lead = $urandom_range(PRIME_LEAD_CLOCKS, int'(t - start_cycle[n-1]));
      if (lead == PRIME_LEAD_CLOCKS) min_lead_count++;
      if (n > 0 && t - lead == start_cycle[n-1]) prime_at_start_count++;
      prime_cycle.push_back(t - lead);
      t += span + $urandom_range(0, idle_max);
      if (t < start_cycle[n] + PRIME_LEAD_CLOCKS) t = start_cycle[n] + PRIME_LEAD_CLOCKS;
    end
    last_cycle = t;

    while (cycle < last_cycle) begin
      if (reset_at >= 0 && cycle == reset_at) begin
        reset_done = 1'b1;
        break;
      end

      // Prime
      corr_code_prime_valid <= 1'b0;
      if (prime_next < slots.size() && prime_cycle[prime_next] == cycle) begin
        corr_code_prime_valid <= 1'b1;
        corr_code_prime <= slots[prime_next].prime();
        prime_next++;
      end

      // Group
      corr_code_group_valid <= 1'b0;
      corr_code_group_start <= 1'b0;
      if (group_slot + 1 < slots.size() && start_cycle[group_slot+1] == cycle) begin
        if (group_slot >= 0 && slots[group_slot].emitted < slots[group_slot].groups) begin
          fail("test schedule cut a slot short");
        end
        group_slot++;
        gap_left = slots[group_slot].gaps ? slots[group_slot].groups / 4 : 0;
      end
      if (group_slot >= 0 && slots[group_slot].emitted < slots[group_slot].groups) begin
        code_slot slot = slots[group_slot];
        bit first = (slot.emitted == 0);
        if (!first && gap_left > 0 && $urandom_range(0, 3) == 0) begin
          gap_left--;
        end else begin
          code_group_t group;
          replica_expect_t expected;
          slot.next_group(group, expected.bits);
          expected.due = cycle + REPLICA_EDGES;
          replica_queue.push_back(expected);
          corr_code_group_valid <= 1'b1;
          corr_code_group_start <= first;
          corr_code_group <= group;
        end
      end
      @(posedge core_clk);
    end

    corr_code_prime_valid <= 1'b0;
    corr_code_group_valid <= 1'b0;
    corr_code_group_start <= 1'b0;
  endtask

  task automatic drain();
    repeat (REPLICA_EDGES + 2) @(posedge core_clk);
    if (replica_queue.size() != 0) begin
      fail($sformatf("%0d replicas never arrived", replica_queue.size()));
      replica_queue.delete();
    end
  endtask

  // Host writes
  code_write_t write_queue[$];
  bit background_writes = 1'b0;
  int writes_accepted = 0;

  function automatic code_write_t random_scratch_write();
    code_write_t value;
    value.data = {$urandom, $urandom};
    value.secondary = 1'($urandom);
    if (value.secondary) begin
      // Some writes land past the secondary table and must be dropped.
      if ($urandom_range(0, 7) == 0)
        value.addr = PRIMARY_ADDR_W'($urandom_range(SECONDARY_WORDS, ADDR_SPACE_WORDS - 1));
      else value.addr = PRIMARY_ADDR_W'($urandom_range(SCRATCH_SEC_WORD, SECONDARY_WORDS - 1));
    end else begin
      value.addr = PRIMARY_ADDR_W'($urandom_range(SCRATCH_WORD, PRIMARY_WORDS - 1));
    end
    return value;
  endfunction

  initial begin
    bit pending = 1'b0;
    int wait_clocks = 0;
    forever begin
      @(posedge core_clk);
      if (pending && core_rst_n && code_host_write_ready) begin
        if (!host_code_write.secondary) primary_model[host_code_write.addr] = host_code_write.data;
        else if (host_code_write.addr < SECONDARY_WORDS) begin
          secondary_model[host_code_write.addr] = host_code_write.data;
        end
        writes_accepted++;
        if (wait_clocks > host_wait_max) host_wait_max = wait_clocks;
        pending = 1'b0;
      end else if (pending) begin
        wait_clocks++;
      end
      if (!pending) begin
        if (write_queue.size() != 0) begin
          host_code_write <= write_queue.pop_front();
          pending = 1'b1;
        end else if (background_writes && $urandom_range(0, 3) != 0) begin
          host_code_write <= random_scratch_write();
          pending = 1'b1;
        end
        wait_clocks = 0;
      end
      host_code_write_valid <= pending;
    end
  end

  // Sync reads
  bit background_reads = 1'b0;
  int unsigned read_list[$];

  typedef struct {
    longint due;
    logic [WORD_W-1:0] data;
  } read_expect_t;

  read_expect_t read_queue[$];

  initial begin
    bit pending = 1'b0;
    forever begin
      @(posedge core_clk);
      // Returned data
      if (!core_rst_n || current_case < 0) begin
        read_queue.delete();
      end else begin
        if (code_sync_read_data_valid) begin
          if (read_queue.size() == 0) begin
            fail("sync data without a read");
          end else begin
            read_expect_t expected;
            expected = read_queue.pop_front();
            if (expected.due != cycle) fail("sync data late");
            else if (code_sync_read_data !== expected.data) begin
              fail($sformatf("sync data %h, expected %h", code_sync_read_data, expected.data));
            end else pass_check();
          end
        end else if (read_queue.size() != 0 && read_queue[0].due <= cycle) begin
          fail("sync data missing");
          void'(read_queue.pop_front());
        end
      end

      // Accepted read
      if (pending && core_rst_n && code_sync_read_ready) begin
        read_expect_t expected;
        expected.due = cycle + 1;
        expected.data = (sync_code_read_addr < SECONDARY_WORDS) ?
            secondary_model[sync_code_read_addr] : '0;
        read_queue.push_back(expected);
        pending = 1'b0;
      end
      if (!pending) begin
        if (read_list.size() != 0) begin
          sync_code_read_addr <= SECONDARY_ADDR_W'(read_list.pop_front());
          pending = 1'b1;
        end else if (background_reads && $urandom_range(0, 7) == 0) begin
          sync_code_read_addr <= SECONDARY_ADDR_W'($urandom);
          pending = 1'b1;
        end
      end
      sync_code_read_valid <= pending;
    end
  end

  task automatic wait_host_idle();
    while (write_queue.size() != 0 || host_code_write_valid || read_list.size() != 0 ||
           sync_code_read_valid || read_queue.size() != 0) begin
      @(posedge core_clk);
    end
  endtask

  task automatic run_slots(int count, int len_kind, int rate_kind, bit gaps, int scratch);
    code_slot slots[$];
    for (int n = 0; n < count; n++) begin
      int unsigned len;
      int kind;
      code_slot slot;
      case (len_kind)
        0: len = 10230;
        1: len = 4092;
        2: begin
          len = pick_len();
          while (scratch != 0 && len > (PRIMARY_WORDS / WORDS_PER_SLOT - SCRATCH_SLOT) * PRIMARY_SLOT_CHIPS) begin
            len = pick_len();
          end
        end
        3: len = $urandom_range(4, 200);
        4: len = $urandom_range(1, 3);
        default: len = $urandom_range(WORD_W, 4 * WORD_W);
      endcase
      kind = (rate_kind < 0) ? $urandom_range(0, 3) : rate_kind;
      slot = make_slot(len, kind, $urandom_range(0, 3) != 0, pick_sec_len(), scratch);
      if (gaps) begin
        slot.gaps = 1'($urandom);
        slot.groups = $urandom_range(0, 3) == 0 ? $urandom_range(1, GROUPS_PER_SLOT) :
            GROUPS_PER_SLOT;
      end
      slots.push_back(slot);
    end
    play(slots);
    drain();
  endtask

  function automatic void check_case(bit condition, string message);
    if (!condition) fail(message);
  endfunction

  // Cases
  initial begin
    int passed = 0;
    int failed = 0;

    for (int n = 0; n < 3; n++) modulation_count[n] = 0;
    for (int n = 0; n < SAMPLES_PER_WORD; n++) begin
      wrap_position_count[n] = 0;
      swap_position_count[n] = 0;
    end
    host_code_boc_mask = {1'($urandom), $urandom};

    repeat (4) @(posedge core_clk);
    core_rst_n <= 1'b1;

    begin_case("table load and read-back");
    for (int word = 0; word < PRIMARY_WORDS; word++) begin
      code_write_t value;
      value.secondary = 1'b0;
      value.addr = PRIMARY_ADDR_W'(word);
      value.data = {$urandom, $urandom};
      write_queue.push_back(value);
    end
    for (int word = 0; word < SECONDARY_WORDS; word++) begin
      code_write_t value;
      value.secondary = 1'b1;
      value.addr = PRIMARY_ADDR_W'(word);
      value.data = {$urandom, $urandom};
      write_queue.push_back(value);
    end
    wait_host_idle();
    check_case(writes_accepted == PRIMARY_WORDS + SECONDARY_WORDS, "table writes lost");
    for (int word = 0; word < SECONDARY_WORDS; word++) read_list.push_back(word);
    for (int word = 0; word < 16; word++)
    read_list.push_back(SECONDARY_WORDS + $urandom_range(0, 511));
    wait_host_idle();
    check_case(case_checks[current_case] == SECONDARY_WORDS + 16, "sync reads lost");

    background_writes = 1'b1;
    background_reads  = 1'b1;

    begin_case("length 10230, wrap in slot, minimum lead");
    lead_mode = 0;
    idle_max  = 4;
    run_slots(60, 0, 0, 1'b0, 0);

    begin_case("length 4092, random rates and leads");
    lead_mode = 1;
    run_slots(60, 1, -1, 1'b0, 0);

    begin_case("random lengths with group gaps");
    run_slots(150, 2, -1, 1'b1, 0);

    begin_case("short codes, many wraps");
    run_slots(80, 3, 3, 1'b0, 0);

    begin_case("codes below four chips, unwiped");
    run_slots(20, 4, -1, 1'b0, 0);

    begin_case("secondary word crossings");
    run_slots(80, 5, 3, 1'b0, 0);

    begin_case("back-to-back slots at minimum lead");
    lead_mode = 0;
    idle_max  = 0;
    run_slots(80, 2, -1, 1'b0, 0);
    idle_max = 4;

    begin_case("codes rewritten by background writes");
    background_writes = 1'b0;
    wait_host_idle();
    run_slots(40, 2, -1, 1'b0, 1);
    background_writes = 1'b1;

    begin_case("secondary restart and wipe swaps");
    swap_percent = 90;
    run_slots(150, 2, -1, 1'b0, 0);
    run_slots(100, 5, 3, 1'b0, 0);
    swap_percent = 0;

    begin_case("TMBOC mask change between slots");
    host_code_boc_mask = {1'($urandom), $urandom};
    run_slots(30, 0, 0, 1'b0, 0);

    begin_case("core reset in mid-traffic");
    begin
      code_slot slots[$];
      code_write_t held_write;
      background_writes = 1'b0;
      wait_host_idle();
      for (int n = 0; n < 6; n++) slots.push_back(make_slot(10230, 0, 1'b1, pick_sec_len(), 0));
      reset_at = cycle + 40 + 2 * SLOT_PERIOD + $urandom_range(10, 100);
      play(slots);
      reset_at = -1;
      check_case(reset_done, "reset not reached");
      core_rst_n <= 1'b0;
      corr_code_prime_valid <= 1'b0;
      corr_code_group_valid <= 1'b0;
      @(posedge core_clk);
      replica_queue.delete();

      // A host write and a sync read are held through the reset so that
      // they meet the first clock after the release, as does the prime.
      held_write.secondary = 1'b1;
      held_write.addr = PRIMARY_ADDR_W'($urandom_range(SCRATCH_SEC_WORD, SECONDARY_WORDS - 1));
      held_write.data = {$urandom, $urandom};
      write_queue.push_back(held_write);
      read_list.push_back($urandom_range(0, SECONDARY_WORDS - 1));
      repeat (2) @(posedge core_clk);
      while (!host_code_write_valid || !sync_code_read_valid) @(posedge core_clk);
      check_case(host_code_write == held_write, "held write not on the port at the release");
      slots.delete();
      slots.push_back(make_slot(4092, 2, 1'b1, pick_sec_len(), 0));
      slots.push_back(make_slot(10230, 0, 1'b1, pick_sec_len(), 0));
      core_rst_n <= 1'b1;
      lead_mode = 0;
      play(slots, PRIME_LEAD_CLOCKS);
      drain();
      read_list.push_back(int'(held_write.addr));
      wait_host_idle();
      check_case(secondary_model[held_write.addr] == held_write.data, "held write not accepted");
      background_writes = 1'b1;
      check_case(host_wait_max <= MAX_HOST_WAIT, "host write waited too long");
    end

    begin_case("coverage of wraps, crossings and leads");
    for (int n = 0; n < SAMPLES_PER_WORD; n++) begin
      check_case(wrap_position_count[n] > 0, $sformatf("no wrap at sample %0d", n));
    end
    check_case(sec_wrap_count > 0, "no secondary wrap");
    check_case(sec_crossing_count > 0, "no secondary word crossing");
    check_case(primary_crossing_count > 0, "no primary word crossing");
    check_case(min_lead_count > 0, "no prime at minimum lead");
    check_case(prime_at_start_count > 0, "no prime in the clock of a slot start");
    check_case(tmboc_masked_count > 0, "no masked TMBOC chip");
    for (int n = 0; n < SAMPLES_PER_WORD; n++) begin
      check_case(swap_position_count[n] > 0, $sformatf("no swap at sample %0d", n));
    end
    check_case(wipe_start_count > 0, "no wipe starting at a swap");
    check_case(wipe_stop_count > 0, "no wipe ending at a swap");
    check_case(swap_first_group_count > 0, "no swap in a slot's first group");
    for (int n = 0; n < 3; n++) check_case(modulation_count[n] > 0, "modulation not used");
    pass_check();
    begin
      string counts = "";
      foreach (wrap_position_count[n]) counts = {counts, $sformatf(" %0d", wrap_position_count[n])};
      $display(
          "coverage: wraps by sample%s, secondary wraps %0d, crossings %0d, primary crossings %0d",
          counts, sec_wrap_count, sec_crossing_count, primary_crossing_count);
    end
    $display(
        "coverage: minimum leads %0d, primes at a start %0d, masked TMBOC samples %0d, longest host wait %0d",
        min_lead_count, prime_at_start_count, tmboc_masked_count, host_wait_max);
    begin
      string counts = "";
      foreach (swap_position_count[n]) counts = {counts, $sformatf(" %0d", swap_position_count[n])};
      $display("coverage: swaps by sample%s, wipe starts %0d, wipe stops %0d, in a first group %0d",
               counts, wipe_start_count, wipe_stop_count, swap_first_group_count);
    end

    background_writes = 1'b0;
    background_reads  = 1'b0;
    wait_host_idle();

    foreach (case_names[n]) begin
      print_case(n);
      if (case_errors[n] == 0 && case_checks[n] > 0) passed++;
      else failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "code memory unit test failed");
    $finish;
  end

  function automatic void print_case(int n);
    $display("%-44s %s (%0d checks, %0d errors)", case_names[n],
             (case_errors[n] == 0 && case_checks[n] > 0) ? "PASS" : "FAIL", case_checks[n],
             case_errors[n]);
  endfunction

  // Cycle watchdog
  initial begin
    repeat (400000) @(posedge core_clk);
    $fatal(1, "watchdog: the test did not finish in 400,000 clocks");
  end

endmodule
