// Unit testbench for ppy_ingress

module ppy_ingress_tb;

  import ppy_pkg::*;

  localparam int CORE_PERIOD = 2444;
  localparam int FE_PERIOD_NOMINAL = 24440;
  localparam int WATCHDOG_CLOCKS = 4_000_000;
  localparam int ALIGN_SAMPLES = 64;

  // Wipe-off tables as printed in the interface specification, Per-sample arithmetic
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

  // Clocks
  int   fe_period = FE_PERIOD_NOMINAL;
  logic fe_clk = 1'b0;
  logic core_clk = 1'b0;

  always #(CORE_PERIOD / 2) core_clk = !core_clk;

  initial begin
    forever #(fe_period / 2) fe_clk = !fe_clk;
  end

  // DUT
  logic                fe_rst_n;
  logic                fe_valid;
  logic         [ 3:0] fe_i;
  logic         [ 3:0] fe_q;
  logic                core_rst_n;
  logic                two_bit;
  sample_time_t        sample_time;
  logic                block_valid;
  block_info_t         block;
  logic                read_en;
  logic                read_buffer;
  logic         [ 6:0] read_addr;
  logic         [63:0] read_data;
  logic                capture_start;
  capture_cfg_t        capture_cfg;
  logic                capture_abort;
  logic                capture_started;
  sample_time_t        capture_s0;
  logic                snap_valid;
  logic         [63:0] snap_data;
  logic                capture_done;
  logic                capture_aborted;
  logic                search_gap;

  ppy_ingress u_dut (
      .fe_clk                        (fe_clk),
      .fe_rst_n                      (fe_rst_n),
      .fe_valid                      (fe_valid),
      .fe_i                          (fe_i),
      .fe_q                          (fe_q),
      .core_clk                      (core_clk),
      .core_rst_n                    (core_rst_n),
      .host_ingress_two_bit          (two_bit),
      .ingress_host_sample_time      (sample_time),
      .ingress_corr_block_valid      (block_valid),
      .ingress_corr_block            (block),
      .corr_ingress_read_en          (read_en),
      .corr_ingress_read_buffer      (read_buffer),
      .corr_ingress_read_addr        (read_addr),
      .ingress_corr_read_data        (read_data),
      .search_ingress_capture_start  (capture_start),
      .search_ingress_capture_cfg    (capture_cfg),
      .search_ingress_capture_abort  (capture_abort),
      .ingress_search_capture_started(capture_started),
      .ingress_search_capture_s0     (capture_s0),
      .ingress_search_snap_valid     (snap_valid),
      .ingress_search_snap_data      (snap_data),
      .ingress_search_capture_done   (capture_done),
      .ingress_search_capture_aborted(capture_aborted),
      .ingress_search_gap            (search_gap)
  );

  // Bookkeeping
  int errors = 0;
  int passed = 0;
  int failed = 0;
  longint core_clocks = 0;

  function automatic void fail(string message);
    errors++;
    $display("[%0t] ERROR: %s", $time, message);
  endfunction

  always @(posedge core_clk) begin
    core_clocks++;
    if (core_clocks > WATCHDOG_CLOCKS) begin
      fail("watchdog expired");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Front-end driver, every sample the DUT can take is recorded
  bit         drive_enable = 1'b0;
  int         valid_percent = 95;
  logic [3:0] driven_i            [$];
  logic [3:0] driven_q            [$];

  always @(negedge fe_clk) begin
    fe_valid <= drive_enable && ($urandom_range(99) < valid_percent);
    fe_i     <= 4'($urandom);
    fe_q     <= 4'($urandom);
  end

  always @(posedge fe_clk) begin
    if (fe_rst_n && fe_valid) begin
      driven_i.push_back(fe_i);
      driven_q.push_back(fe_q);
    end
  end

  // Reference sample arithmetic from the Samples section
  function automatic int level(logic [3:0] code, bit two_bit_mode);
    int sign;
    int magnitude;
    sign = two_bit_mode ? int'(code[1]) : int'(code[3]);
    magnitude = two_bit_mode ? int'(code[0]) : int'(code[2:0]);
    return (1 - 2 * sign) * (2 * magnitude + 1);
  endfunction

  function automatic logic [3:0] buffer_code(logic [3:0] code, bit two_bit_mode);
    return two_bit_mode ? {code[1], 2'b00, code[0]} : code;
  endfunction

  function automatic logic [7:0] expected_byte(int index, bit two_bit_mode);
    return {buffer_code(driven_q[index], two_bit_mode), buffer_code(driven_i[index], two_bit_mode)};
  endfunction

  // Block checking state
  bit            aligned = 1'b0;
  int            search_from = 0;
  int            max_slip = 0;
  int            next_expected = 0;
  bit            expect_index_valid = 1'b0;
  longint        expected_index = 0;
  bit            expected_gap = 1'b0;
  int            blocks_checked = 0;
  bit            last_block_valid = 1'b0;
  longint        last_index = 0;
  bit            last_buffer = 1'b0;
  logic   [63:0] last_words                [128];
  int            block_base                [longint];

  function automatic void check_block(block_info_t info, sample_time_t time_at_valid,
                                      logic [63:0] words[128]);
    int mismatches = 0;
    if (!aligned) begin
      int found = -1;
      for (int p = search_from; p <= search_from + max_slip; p++) begin
        bit match = 1'b1;
        if (p + SAMPLES_PER_BLOCK > driven_i.size()) break;
        for (int n = 0; n < ALIGN_SAMPLES; n++) begin
          if (words[n/8][8*(n%8)+:8] != expected_byte(p + n, two_bit)) match = 1'b0;
        end
        if (match) begin
          found = p;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "block %0d matches no driven samples within %0d of the reset", info.index, max_slip));
        return;
      end
      $display("[%0t] block %0d aligned %0d samples after the reset release", $time, info.index,
               found - search_from);
      aligned = 1'b1;
      next_expected = found;
    end
    for (int n = 0; n < SAMPLES_PER_BLOCK; n++) begin
      logic [7:0] expected;
      expected = expected_byte(next_expected + n, two_bit);
      if (words[n/8][8*(n%8)+:8] != expected && mismatches++ < 4) begin
        fail($sformatf(
             "block %0d sample %0d is %02h, expected %02h",
             info.index,
             n,
             words[n/8][8*(n%8)+:8],
             expected
             ));
      end
    end
    if (expect_index_valid && info.index != expected_index) begin
      fail($sformatf("block index %0d, expected %0d", info.index, expected_index));
    end
    if (info.gap != expected_gap) begin
      fail($sformatf("block %0d gap %0b, expected %0b", info.index, info.gap, expected_gap));
    end
    if (time_at_valid[TIME_W-1:10] != info.index + 1) begin
      fail($sformatf("sample time %0d at block %0d announcement", time_at_valid, info.index));
    end
    if (last_block_valid && info.buffer == last_buffer) begin
      fail($sformatf("block %0d reuses buffer %0b", info.index, info.buffer));
    end
    block_base[info.index] = next_expected;
    next_expected += SAMPLES_PER_BLOCK;
    expect_index_valid = 1'b1;
    expected_index = info.index + 1;
    expected_gap = 1'b0;
    last_block_valid = 1'b1;
    last_index = info.index;
    last_buffer = info.buffer;
    last_words = words;
    blocks_checked++;
  endfunction

  // Correlator model, reads every announced block in the 128 clocks after it
  bit                  reader_busy = 1'b0;
  bit                  reread_request = 1'b0;
  bit                  first_clock_read = 1'b0;
  bit                  reread_active = 1'b0;
  int                  reread_checked = 0;
  block_info_t         reader_info;
  sample_time_t        reader_time;
  logic         [63:0] reader_words             [128];
  int                  read_count = 0;
  bit                  read_pending = 1'b0;
  int                  pending_addr = 0;
  bit                  read_pending_late = 1'b0;
  int                  pending_addr_late = 0;
  int                  gap_pulses = 0;

  always @(negedge core_clk) begin
    if (search_gap) gap_pulses++;

    // A word arrives two clocks after its read
    if (read_pending_late) reader_words[pending_addr_late] = read_data;
    read_pending_late = read_pending;
    pending_addr_late = pending_addr;
    read_pending = 1'b0;
    read_en <= 1'b0;

    if (reader_busy && read_count == 128 && !read_pending_late) begin
      reader_busy = 1'b0;
      if (!core_rst_n) begin
        // Resets are only applied while the reader is idle
        fail("reset while a block was being read");
      end else if (reread_active) begin
        reread_active = 1'b0;
        reread_checked++;
        for (int w = 0; w < 128; w++) begin
          if (reader_words[w] != last_words[w]) begin
            fail($sformatf("reread of buffer %0b word %0d differs", last_buffer, w));
            break;
          end
        end
      end else begin
        check_block(reader_info, reader_time, reader_words);
      end
    end

    if (core_rst_n && block_valid) begin
      if (reader_busy) fail("block announced while the previous one is still being read");
      reader_busy   = 1'b1;
      reread_active = 1'b0;
      reader_info   = block;
      reader_time   = sample_time;
      read_count    = 0;
    end else if (reread_request && !reader_busy) begin
      reread_request = 1'b0;
      reader_busy    = 1'b1;
      reread_active  = 1'b1;
      read_count     = 0;
    end

    if (first_clock_read) begin
      // Only exercises the port, the buffers hold no announced block after a core reset
      first_clock_read = 1'b0;
      read_en     <= 1'b1;
      read_buffer <= 1'b0;
      read_addr   <= '0;
    end else if (reader_busy && read_count < 128) begin
      read_en     <= 1'b1;
      read_buffer <= reread_active ? last_buffer : reader_info.buffer;
      read_addr   <= 7'(read_count);
      read_pending = 1'b1;
      pending_addr = read_count;
      read_count++;
    end
  end

  // Snapshot monitor
  typedef struct {
    sample_time_t requested_at;
    capture_cfg_t cfg;
    bit           two_bit_mode;
    bit           started;
    sample_time_t s0;
    bit           done;
    bit           aborted;
    logic [63:0]  words[$];
  } capture_t;

  capture_t capture;
  bit       capture_open = 1'b0;

  always @(negedge core_clk) begin
    if (core_rst_n && capture_open) begin
      if (capture_started) begin
        capture.started = 1'b1;
        capture.s0 = capture_s0;
      end
      if (snap_valid) capture.words.push_back(snap_data);
      if (capture_done) capture.done = 1'b1;
      if (capture_aborted) capture.aborted = 1'b1;
    end else if (core_rst_n && (capture_started || snap_valid || capture_done || capture_aborted)) begin
      fail("capture output with no capture requested");
    end
  end

  // Reference snapshot from the Snapshot writer section
  function automatic void expected_snapshot(int base, capture_cfg_t cfg, bit two_bit_mode,
                                            ref logic [63:0] words[$]);
    int decimation;
    int samples;
    logic [63:0] word;
    decimation = int'(cfg.decimation);
    samples = int'(cfg.samples);
    word = '0;
    words.delete();
    for (int j = 0; j < samples; j++) begin
      int sum_i;
      int sum_q;
      logic [3:0] nibble;
      sum_i = 0;
      sum_q = 0;
      for (int d = 0; d < decimation; d++) begin
        int n;
        longint unsigned phase;
        int table_index;
        int i_level;
        int q_level;
        n = j * decimation + d;
        phase = (longint'(n) * longint'(cfg.if_word)) & 64'hFFFF_FFFF;
        table_index = int'(phase >> 27);
        i_level = level(driven_i[base+n], two_bit_mode);
        q_level = level(driven_q[base+n], two_bit_mode);
        sum_i += i_level * COS_TABLE[table_index] + q_level * SIN_TABLE[table_index];
        sum_q += q_level * COS_TABLE[table_index] - i_level * SIN_TABLE[table_index];
      end
      nibble[1] = sum_i < 0;
      nibble[0] = (sum_i < 0 ? -sum_i : sum_i) >= int'(cfg.threshold);
      nibble[3] = sum_q < 0;
      nibble[2] = (sum_q < 0 ? -sum_q : sum_q) >= int'(cfg.threshold);
      word[4*(j%16)+:4] = nibble;
      if (j % 16 == 15 || j == samples - 1) begin
        words.push_back(word);
        word = '0;
      end
    end
  endfunction

  // Helpers
  task automatic core_cycles(int count);
    repeat (count) @(negedge core_clk);
  endtask

  task automatic wait_blocks(int count);
    int target;
    target = blocks_checked + count;
    while (blocks_checked < target) @(negedge core_clk);
  endtask

  task automatic wait_reader_idle();
    while (reader_busy || reread_request) @(negedge core_clk);
  endtask

  task automatic wait_mid_block();
    wait_reader_idle();
    while (sample_time[9:0] < 10'd300 || sample_time[9:0] > 10'd700) @(negedge core_clk);
  endtask

  // Issue a request at a falling core clock edge, so the DUT takes it at the next rising edge
  task automatic request_capture(int samples, int decimation, logic [31:0] if_word, int threshold);
    capture.words.delete();
    capture.started = 1'b0;
    capture.done = 1'b0;
    capture.aborted = 1'b0;
    capture.s0 = '0;
    capture.cfg = '{
        threshold: 16'(threshold),
        if_word: if_word,
        decimation: 6'(decimation),
        samples: 19'(samples)
    };
    capture.two_bit_mode = two_bit;
    capture.requested_at = sample_time;
    capture_open = 1'b1;
    capture_cfg   <= capture.cfg;
    capture_start <= 1'b1;
    @(negedge core_clk);
    capture_start <= 1'b0;
  endtask

  task automatic wait_capture_end(int limit);
    int clocks = 0;
    while (!capture.done && !capture.aborted && clocks < limit) begin
      @(negedge core_clk);
      clocks++;
    end
    if (!capture.done && !capture.aborted) fail("capture did not finish");
  endtask

  task automatic check_capture();
    logic [63:0] expected[$];
    longint block_index;
    sample_time_t s0_expected;
    s0_expected = (capture.requested_at + 1023) & ~48'd1023;
    if (!capture.started) begin
      fail("capture never started");
      return;
    end
    if (capture.s0 != s0_expected) begin
      fail($sformatf("capture S0 %0d, expected %0d", capture.s0, s0_expected));
    end
    if (!capture.done || capture.aborted) begin
      fail("capture ended without done");
      return;
    end

    // The block holding S0 gives the first sample's place in the driven stream
    block_index = longint'(capture.s0 >> 10);
    while (!block_base.exists(block_index)) @(negedge core_clk);
    expected_snapshot(block_base[block_index], capture.cfg, capture.two_bit_mode, expected);
    if (capture.words.size() != expected.size()) begin
      fail($sformatf("capture gave %0d words, expected %0d", capture.words.size(), expected.size()
           ));
    end
    for (int w = 0; w < expected.size() && w < capture.words.size(); w++) begin
      if (capture.words[w] != expected[w]) begin
        fail($sformatf(
             "snapshot word %0d is %016h, expected %016h", w, capture.words[w], expected[w]));
        break;
      end
    end
    capture_open = 1'b0;
  endtask

  task automatic run_capture(int samples, int decimation, logic [31:0] if_word, int threshold);
    request_capture(samples, decimation, if_word, threshold);
    wait_capture_end(samples * decimation * 12 + 30_000);
    check_capture();
  endtask

  task automatic front_end_reset(int fe_clocks);
    @(negedge fe_clk);
    #(fe_period / 5);
    fe_rst_n = 1'b0;
    aligned = 1'b0;
    expected_gap = 1'b1;
    repeat (fe_clocks) @(negedge fe_clk);
    fe_rst_n = 1'b1;
    search_from = driven_i.size();
    max_slip = 0;
  endtask

  task automatic core_reset(int clocks);
    @(negedge core_clk);
    core_rst_n = 1'b0;
    aligned = 1'b0;
    expect_index_valid = 1'b1;
    expected_index = 0;
    last_block_valid = 1'b0;
    block_base.delete();
    repeat (clocks) @(negedge core_clk);
    core_rst_n = 1'b1;
    search_from = driven_i.size();
    max_slip = 8;
  endtask

  task automatic scenario_end(string name, int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // Scenarios
  initial begin
    int errors_before;
    int gaps_before;
    int words_before;

    fe_rst_n = 1'b0;
    core_rst_n = 1'b0;
    two_bit = 1'b0;
    read_en = 1'b0;
    read_buffer = 1'b0;
    read_addr = '0;
    capture_start = 1'b0;
    capture_abort = 1'b0;
    capture_cfg = '0;
    repeat (4) @(negedge fe_clk);
    fe_rst_n = 1'b1;
    repeat (2) @(negedge fe_clk);
    @(negedge core_clk);
    core_rst_n = 1'b1;
    expect_index_valid = 1'b1;
    expected_index = 0;

    // The front end sees the core leave reset a few of its clocks later
    repeat (8) @(negedge fe_clk);
    search_from = driven_i.size();
    max_slip = 8;
    drive_enable = 1'b1;

    // 1
    errors_before = errors;
    gaps_before = gap_pulses;
    wait_blocks(4);
    if (gap_pulses != gaps_before) fail("gap pulse in uninterrupted traffic");
    scenario_end("blocks, 4-bit samples, nominal clock ratio", errors_before);

    // 2
    errors_before = errors;
    run_capture(37, 1, $urandom, 0);
    run_capture(64, 4, $urandom, 60);
    run_capture(300, 3, 32'h1000_0000, 40);
    run_capture(20, 40, $urandom, 900);
    scenario_end("snapshot captures, 4-bit samples", errors_before);

    // 3
    errors_before = errors;
    gaps_before   = gap_pulses;
    wait_mid_block();
    request_capture(4000, 1, $urandom, 30);
    while (!capture.started) @(negedge core_clk);
    core_cycles(2000);
    front_end_reset(5);
    reread_request = 1'b1;
    core_cycles(40);
    if (!capture.aborted || capture.done) fail("front-end reset did not abort the capture");
    if (reread_checked == 0) wait_reader_idle();
    words_before = capture.words.size();
    capture_open = 1'b0;
    if (gap_pulses != gaps_before + 1) begin
      fail($sformatf("%0d gap pulses for one front-end reset", gap_pulses - gaps_before));
    end
    expected_index = last_index + 1;
    wait_blocks(2);
    if (reread_checked != 1) fail("reread after the front-end reset did not run");
    scenario_end("front-end reset mid-block and mid-capture, reread after it", errors_before);

    // 4
    errors_before = errors;
    wait_mid_block();
    front_end_reset(3);
    // Capture request in the first core clock after the reset
    @(negedge core_clk);
    request_capture(100, 2, $urandom, 20);
    wait_capture_end(40_000);
    check_capture();
    wait_blocks(1);
    scenario_end("capture requested right after a front-end reset", errors_before);

    // 5
    errors_before = errors;
    gaps_before   = gap_pulses;
    wait_mid_block();
    core_reset(60);
    if (sample_time != '0) fail("sample time not 0 after core reset");
    expected_gap = 1'b1;
    first_clock_read = 1'b1;
    request_capture(80, 5, $urandom, 50);
    wait_capture_end(40_000);
    check_capture();
    wait_blocks(2);
    if (gap_pulses != gaps_before + 1) begin
      fail($sformatf("%0d gap pulses after a core reset with drops", gap_pulses - gaps_before));
    end
    scenario_end("core reset mid-traffic, capture and read in the first clock after it",
                 errors_before);

    // 6
    errors_before = errors;
    gaps_before   = gap_pulses;
    wait_mid_block();
    drive_enable = 1'b0;
    core_cycles(30);
    two_bit = 1'b1;
    core_reset(60);
    repeat (8) @(negedge fe_clk);
    drive_enable = 1'b1;
    expected_gap = 1'b0;
    wait_blocks(2);
    run_capture(150, 4, $urandom, 6);
    run_capture(33, 10, $urandom, 0);
    if (gap_pulses != gaps_before) fail("gap pulse after a core reset without drops");
    scenario_end("2-bit samples after a core reset without drops", errors_before);

    // 7
    errors_before = errors;
    wait_reader_idle();
    fe_period = 24200;
    wait_blocks(3);
    run_capture(200, 4, $urandom, 25);
    scenario_end("front-end clock 1% fast", errors_before);

    // 8
    errors_before = errors;
    fe_period = 24700;
    wait_blocks(2);
    run_capture(64, 1, $urandom, 10);
    fe_period = FE_PERIOD_NOMINAL;
    scenario_end("front-end clock 1% slow", errors_before);

    // 9
    errors_before = errors;
    request_capture(2000, 2, $urandom, 10);
    while (!capture.started) @(negedge core_clk);
    core_cycles(3000);
    capture_abort <= 1'b1;
    @(negedge core_clk);
    capture_abort <= 1'b0;
    words_before = capture.words.size();
    core_cycles(12_000);
    if (capture.words.size() > words_before + 1 || capture.done || capture.aborted) begin
      fail("capture output after a search abort");
    end
    capture_open = 1'b0;
    run_capture(50, 2, $urandom, 15);
    scenario_end("search abort mid-capture, then a new capture", errors_before);

    $display("%0d blocks checked, %0d core clocks", blocks_checked, core_clocks);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
