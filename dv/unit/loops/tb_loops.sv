// Unit testbench of the loops: bit-exact checks against the C++ reference and loop measurements
module tb_loops;
  import ppy_pkg::*;

  localparam int NUM_CHANNELS = 48;
  localparam real TWO_PI = 6.283185307179586;
  // A code of 1,023 chips, whose code rate limit is the word's own 2^31 - 1, for the dumps that
  // do not test the limit
  localparam int UnlimitedLength = 1023;

  import "DPI-C" function void loops_model_init(input string table_path);
  import "DPI-C" function void loops_model_reset();
  import "DPI-C" function int loops_model_entry(
    input  int row,
    input  int column,
    output int base,
    output int step
  );
  import "DPI-C" function int loops_model_dump(
    input  int channel,
    input  int task_id,
    input  int flags,
    input  int carrier_freq,
    input  int code_rate,
    input  int ratio,
    input  int pll_bw,
    input  int fll_bw,
    input  int dll_bw,
    input  int samples,
    input  int next_samples,
    input  int early_spacing,
    input  int code_len,
    input  int modulation,
    input  int epoch_time,
    input  int e_i,
    input  int e_q,
    input  int p_i,
    input  int p_q,
    input  int l_i,
    input  int l_q,
    output int carrier_word,
    output int code_word,
    output int pll_error,
    output int fll_error,
    output int dll_error
  );
  import "DPI-C" function longint loops_model_code_state(input int channel);
  import "DPI-C" function void loops_model_gains(
    input  int  pll_bw,
    input  int  fll_bw,
    input  int  dll_bw,
    input  int  samples,
    input  int  early_spacing,
    input  int  code_rate,
    input  int  modulation,
    output real pll_gains[3],
    output real fll_gains[2],
    output real dll_gains[2]
  );

  logic core_clk = 1'b0;
  logic core_rst_n = 1'b0;
  logic host_loops_update_records = 1'b1;
  logic corr_loops_dump_valid = 1'b0;
  logic loops_corr_dump_ready;
  dump_t corr_loops_dump = '0;
  logic loops_mgr_update_valid;
  logic mgr_loops_update_ready;
  nco_update_t loops_mgr_update;
  logic loops_host_record_valid;
  logic host_loops_record_ready;
  record_t loops_host_record;

  always #1 core_clk = !core_clk;

  ppy_loops #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .core_clk                 (core_clk),
      .core_rst_n               (core_rst_n),
      .host_loops_update_records(host_loops_update_records),
      .corr_loops_dump_valid    (corr_loops_dump_valid),
      .loops_corr_dump_ready    (loops_corr_dump_ready),
      .corr_loops_dump          (corr_loops_dump),
      .loops_mgr_update_valid   (loops_mgr_update_valid),
      .mgr_loops_update_ready   (mgr_loops_update_ready),
      .loops_mgr_update         (loops_mgr_update),
      .loops_host_record_valid  (loops_host_record_valid),
      .host_loops_record_ready  (host_loops_record_ready),
      .loops_host_record        (loops_host_record)
  );

  // Second table instance for the readback test
  logic                                                       table_enable = 1'b0;
  logic               [     ppy_loops_pkg::TABLE_INDEX_W-1:0] table_row = '0;
  logic               [$clog2(ppy_loops_pkg::NUM_COEFFS)-1:0] table_coeff = '0;
  logic               [     ppy_loops_pkg::TABLE_VALUE_W-1:0] table_base;
  logic signed        [     ppy_loops_pkg::TABLE_VALUE_W-1:0] table_step;

  ppy_loop_gain_table u_table (
      .clk   (core_clk),
      .enable(table_enable),
      .row   (table_row),
      .coeff (table_coeff),
      .base  (table_base),
      .step  (table_step)
  );

  // Scoreboard
  class Scoreboard;
    record_t     records [$];
    nco_update_t updates [$];
    int          errors;
    int          checked;
    int          shown;

    function void check_record(record_t got);
      record_t want;
      if (records.size() == 0) begin
        errors++;
        $display("ERROR unexpected record type %0d channel %0d", got.rtype, got.channel);
        return;
      end
      want = records.pop_front();
      checked++;
      if (got !== want) begin
        errors++;
        shown++;
        if (shown < 10)
          $display(
              "ERROR record type %0d channel %0d\n  got  %h\n  want %h",
              want.rtype,
              want.channel,
              got,
              want
          );
      end
    endfunction

    function void check_update(nco_update_t got);
      nco_update_t want;
      if (updates.size() == 0) begin
        errors++;
        $display("ERROR unexpected update channel %0d", got.channel);
        return;
      end
      want = updates.pop_front();
      checked++;
      if (got !== want) begin
        errors++;
        shown++;
        if (shown < 10)
          $display(
              "ERROR update channel %0d (code, carrier, block, task)\n  got  %h %h %h %0d\n  want %h %h %h %0d",
              got.channel,
              got.code_rate,
              got.carrier_freq,
              got.dump_block,
              got.task_id,
              want.code_rate,
              want.carrier_freq,
              want.dump_block,
              want.task_id
          );
      end
    endfunction

    function bit empty();
      return records.size() == 0 && updates.size() == 0;
    endfunction
  endclass

  Scoreboard board = new();
  int passed = 0;
  int failed = 0;
  int update_ready_percent = 100;
  int record_ready_percent = 100;
  int last_pll_error;
  int last_carrier_word;
  int last_code_word;
  int last_dll_error;

  always @(posedge core_clk) begin
    if (core_rst_n && loops_host_record_valid && host_loops_record_ready)
      board.check_record(loops_host_record);
    if (core_rst_n && loops_mgr_update_valid && mgr_loops_update_ready)
      board.check_update(loops_mgr_update);
  end

  // Outputs of the ordinary channels that run beside the saturation cases
  localparam int OrdinaryFirst = 16;
  localparam int OrdinaryCount = 8;
  nco_update_t captured_updates[$];
  record_t     captured_records[$];

  function automatic bit ordinary_channel(int channel);
    return channel >= OrdinaryFirst && channel < OrdinaryFirst + OrdinaryCount;
  endfunction

  always @(posedge core_clk) begin
    if (core_rst_n && loops_host_record_valid && host_loops_record_ready &&
        ordinary_channel(int'(loops_host_record.channel)))
      captured_records.push_back(loops_host_record);
    if (core_rst_n && loops_mgr_update_valid && mgr_loops_update_ready &&
        ordinary_channel(int'(loops_mgr_update.channel)))
      captured_updates.push_back(loops_mgr_update);
  end

  always @(negedge core_clk) begin
    mgr_loops_update_ready  <= ($urandom_range(99) < update_ready_percent);
    host_loops_record_ready <= ($urandom_range(99) < record_ready_percent);
  end

  function automatic logic [ACC_W-1:0] random_sum();
    int width = $urandom_range(31, 0);
    logic [31:0] value = $urandom();
    return 32'($signed(value) >>> (31 - width));
  endfunction

  // Expected outputs of one dump from the reference
  function automatic void expect_dump(dump_t d);
    record_t rec;
    int carrier, code, pll, fll, dll, produced;
    rec = '0;
    rec.rtype = REC_DUMP;
    rec.channel = 8'(d.channel);
    rec.generation = d.generation;
    rec.sample_time = d.epoch_time;
    rec.flags = d.flags;
    rec.flags[FLAG_LOOP_SKIPPED] = d.flags[FLAG_TRUNCATED];
    rec.payload = PAYLOAD_W'({d.code_rate, d.carrier_freq, d.sums});
    board.records.push_back(rec);
    produced = loops_model_dump(
        int'(d.channel),
        int'(d.task_id),
        int'(d.flags),
        d.carrier_freq,
        d.code_rate,
        d.carrier_ratio,
        int'(d.loop.pll_bw),
        int'(d.loop.fll_bw),
        int'(d.loop.dll_bw),
        int'(d.loop.tcoh_samples),
        int'(d.next_tcoh_samples),
        int'(d.early_spacing),
        int'(d.code_len),
        int'(d.modulation),
        int'(d.epoch_time[31:0]),
        d.sums[TAP_E].i,
        d.sums[TAP_E].q,
        d.sums[TAP_P].i,
        d.sums[TAP_P].q,
        d.sums[TAP_L].i,
        d.sums[TAP_L].q,
        carrier,
        code,
        pll,
        fll,
        dll
    );
    if (produced == 0) begin
      board.errors++;
      $display("ERROR the reference made no update for a dump");
    end else begin
      nco_update_t  update;
      block_index_t block = d.epoch_time[TIME_W-1:10];
      update = '{code, carrier, block, d.task_id, d.channel};
      board.updates.push_back(update);
      last_pll_error = pll;
      last_carrier_word = carrier;
      last_code_word = code;
      last_dll_error = dll;
      if (host_loops_update_records) begin
        rec.rtype = REC_UPDATE;
        rec.flags = d.flags;
        rec.payload = PAYLOAD_W'({
          26'd0, block + BLOCK_INDEX_W'(1), 32'd0, dll, fll, pll, code, carrier
        });
        board.records.push_back(rec);
      end
    end
  endfunction

  // Driven on the falling edge to stay clear of the DUT's sampling edge
  task automatic send(dump_t d);
    @(negedge core_clk);
    while (!loops_corr_dump_ready) @(negedge core_clk);
    corr_loops_dump_valid = 1'b1;
    corr_loops_dump = d;
    expect_dump(d);
    @(negedge core_clk);
    corr_loops_dump_valid = 1'b0;
  endtask

  task automatic drain(int limit);
    int waited = 0;
    while (!board.empty() && waited < limit) begin
      @(posedge core_clk);
      waited++;
    end
  endtask

  // Random dump with a legal bandwidth for its tcoh
  function automatic dump_t random_dump(int channel, int task_id);
    dump_t d = '0;
    int samples = $urandom_range(
        9, 0
    ) < 2 ? $urandom_range(
        4092000, 1
    ) : $urandom_range(
        818400, 4092
    );
    for (int k = 0; k < NUM_TAPS; k++) d.sums[k] = '{random_sum(), random_sum()};
    d.carrier_freq = $urandom();
    d.code_rate = $urandom_range(32'h7fff_ffff, 1);
    d.loop.tcoh_samples = TCOH_SAMPLES_W'(samples);
    d.next_tcoh_samples = TCOH_SAMPLES_W'(samples);
    if ($urandom_range(3) == 0) d.next_tcoh_samples = TCOH_SAMPLES_W'($urandom_range(4092000, 1));
    if ($urandom_range(15) == 0) d.next_tcoh_samples = '0;
    d.early_spacing = SPACING_W'($urandom_range(MAX_SPACING));
    // Lengths below 512 chips limit the code rate word, and the rates are drawn over the whole
    // range, so the limit takes a good share of the words
    case ($urandom_range(3))
      0: d.code_len = CHIP_W'($urandom_range(511, 1));
      1: d.code_len = CHIP_W'($urandom_range(520, 504));
      default: d.code_len = CHIP_W'($urandom_range(16383, 1));
    endcase
    d.modulation = modulation_e'($urandom_range(2));
    d.loop.tcoh_periods = 8'($urandom_range(255, 1));
    d.loop.pll_bw = 8'($urandom_range(255, 0));
    d.loop.fll_bw = 8'($urandom_range(3, 0) == 0 ? 0 : $urandom_range(255, 0));
    d.loop.dll_bw = 8'($urandom_range(255, 0));
    // Both intervals keep Bn*T within 0.5
    if (d.next_tcoh_samples > samples) samples = int'(d.next_tcoh_samples);
    while (longint'(d.loop.pll_bw) * samples > 163680000) d.loop.pll_bw = d.loop.pll_bw >> 1;
    while (longint'(d.loop.fll_bw) * samples > 163680000) d.loop.fll_bw = d.loop.fll_bw >> 1;
    while (longint'(d.loop.dll_bw) * samples > 163680000) d.loop.dll_bw = d.loop.dll_bw >> 1;
    d.carrier_ratio = $urandom();
    d.flags[FLAG_WIPED] = $urandom_range(1);
    d.flags[FLAG_FIRST_OF_GEN] = ($urandom_range(9) == 0);
    d.flags[FLAG_TRUNCATED] = ($urandom_range(19) == 0);
    d.flags[FLAG_FIRST_OF_TASK] = ($urandom_range(29) == 0);
    d.flags[FLAG_GAP] = ($urandom_range(29) == 0);
    d.epoch_time = {$urandom(), 16'($urandom())};
    d.generation = 16'($urandom());
    d.task_id = 8'(task_id);
    d.channel = CHAN_W'(channel);
    return d;
  endfunction

  function automatic void verdict(string name, bit ok);
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endfunction

  task automatic reset_dut();
    core_rst_n <= 1'b0;
    repeat (5) @(posedge core_clk);
    board.records.delete();
    board.updates.delete();
    loops_model_reset();
    core_rst_n <= 1'b1;
  endtask

  // Random dumps on all channels with random back-pressure
  task automatic test_random(int count);
    int tasks[NUM_CHANNELS];
    int start_errors = board.errors;
    int start_checked = board.checked;
    foreach (tasks[c]) tasks[c] = $urandom_range(255);
    update_ready_percent = 70;
    record_ready_percent = 60;
    for (int n = 0; n < count; n++) begin
      int channel = $urandom_range(NUM_CHANNELS - 1);
      if ($urandom_range(49) == 0) tasks[channel] = (tasks[channel] + 1) % 256;
      send(random_dump(channel, tasks[channel]));
      repeat ($urandom_range(330, 100)) @(posedge core_clk);
    end
    drain(100000);
    verdict($sformatf("random bit-exact (%0d outputs)", board.checked - start_checked),
            board.errors == start_errors && board.empty() && board.checked > start_checked);
  endtask

  // A block's worth of dumps back to back while the host stalls
  task automatic test_burst();
    longint start_time;
    int start_errors = board.errors;
    update_ready_percent = 100;
    record_ready_percent = 0;
    fork
      begin
        repeat (400) @(posedge core_clk);
        record_ready_percent = 100;
      end
    join_none
    start_time = $time;
    for (int n = 0; n < NUM_CHANNELS; n++) send(random_dump(n, 7));
    drain(20000);
    $display("burst: drained in %0d clocks, %0d records and %0d updates outstanding",
             ($time - start_time) / 2, board.records.size(), board.updates.size());
    verdict("full block burst with a 400-clock host stall",
            board.errors == start_errors && board.empty());
  endtask

  task automatic test_records_off();
    int start_errors = board.errors;
    host_loops_update_records = 1'b0;
    for (int n = 0; n < 20; n++) send(random_dump(n, 9));
    drain(20000);
    host_loops_update_records = 1'b1;
    verdict("update records off", board.errors == start_errors && board.empty());
  endtask

  task automatic test_reset_mid_traffic();
    int start_errors = board.errors;
    for (int n = 0; n < 10; n++) send(random_dump(n, 3));
    repeat (300) @(posedge core_clk);
    reset_dut();
    // a dump in the first cycle after reset
    @(posedge core_clk);
    for (int n = 0; n < 10; n++) send(random_dump(n, 4));
    drain(20000);
    verdict("core reset in mid-traffic", board.errors == start_errors && board.empty());
  endtask

  // Every row and coefficient select of the table against the CSV, each entry with its step to
  // the next row, and zero outside the table
  task automatic test_table_readback();
    int errors = 0;
    int rows = 1 << ppy_loops_pkg::TABLE_INDEX_W;
    int coeffs = 1 << $bits(table_coeff);
    for (int row = 0; row < rows; row++) begin
      for (int coeff = 0; coeff < coeffs; coeff++) begin
        int base = 0;
        int step = 0;
        void'(loops_model_entry(row, coeff, base, step));
        table_enable <= 1'b1;
        table_row    <= ppy_loops_pkg::TABLE_INDEX_W'(row);
        table_coeff  <= $bits(table_coeff)'(coeff);
        @(posedge core_clk);
        table_enable <= 1'b0;
        // the value must hold while enable is low
        @(posedge core_clk);
        #0;
        if (int'(table_base) !== base || int'(table_step) !== step) begin
          errors++;
          if (errors < 10)
            $display(
                "ERROR table row %0d coefficient %0d: got %0d step %0d, want %0d step %0d",
                row,
                coeff,
                table_base,
                table_step,
                base,
                step
            );
        end
      end
    end
    verdict($sformatf("gain table readback (%0d rows, %0d selects)", rows, coeffs), errors == 0);
  endtask

  // One closed-loop bandwidth run. An update takes effect lag samples into the next interval,
  // or from the next block (1,024 - epoch mod 1,024 samples) when lag is -1.
  typedef struct {
    bit  code_loop;
    int  bw;
    int  fll_bw;
    int  samples;
    int  early_spacing;
    int  modulation;
    int  code_rate;
    int  updates;
    int  lag;
    int  impulse_at;
    real delta;
    real dither;
  } bandwidth_run_t;

  function automatic bandwidth_run_t carrier_run(int bw, int fll_bw, int samples, int updates);
    bandwidth_run_t run;
    run = '{1'b0, bw, fll_bw, samples, 2, 0, 32'h4000_0000, updates, -1, 0, 0.4, 0.0};
    return run;
  endfunction

  function automatic bandwidth_run_t code_run(int bw, int samples, int early_spacing, int updates);
    bandwidth_run_t run;
    run = '{1'b1, bw, 0, samples, early_spacing, 0, 32'h4000_0000, updates, -1, 0, 0.4, 0.0};
    return run;
  endfunction

  function automatic int run_lag(bandwidth_run_t run, longint open_epoch);
    int lag = (run.lag >= 0) ? run.lag : 1024 - int'(open_epoch % 1024);
    return (lag > run.samples) ? run.samples : lag;
  endfunction

  // Mean NCO offset over an interval whose first lag samples still run at the head word
  function automatic real interval_mean(real start, real head, real tail, int samples, int lag);
    real n = real'(samples);
    real l = real'(lag);
    return start + (head * (l * l / 2.0 + l * (n - l)) + tail * (n - l) * (n - l) / 2.0) / n;
  endfunction

  // Correlation of a BOC chip with the given number of subcarrier half-periods, for a random
  // code: (-1)^k (n - k) / n at k / n chip and straight lines between
  function automatic real boc_correlation(real tau, int half_periods);
    real magnitude = (tau < 0.0) ? -tau : tau;
    real position = magnitude * real'(half_periods);
    int  k = int'($floor(position));
    real at_k;
    real at_next;
    if (magnitude >= 1.0) return 0.0;
    at_k = ((k % 2 == 0) ? 1.0 : -1.0) * real'(half_periods - k) / real'(half_periods);
    at_next = ((k % 2 == 0) ? -1.0 : 1.0) * real'(half_periods - k - 1) / real'(half_periods);
    return at_k + (at_next - at_k) * (position - real'(k));
  endfunction

  // L1C pilot: 29 BOC(1,1) chips and 4 BOC(6,1) chips in every 33
  function automatic real tmboc_correlation(real tau);
    return 29.0 / 33.0 * boc_correlation(tau, 2) + 4.0 / 33.0 * boc_correlation(tau, 12);
  endfunction

  // Standard normal value (Box-Muller)
  function automatic real gaussian();
    real first = (real'($urandom_range(32'hffff_fffe)) + 1.0) / 4294967296.0;
    real second = real'($urandom()) / 4294967296.0;
    return $sqrt(-2.0 * $ln(first)) * $cos(TWO_PI * second);
  endfunction

  // Closed-loop impulse response; returns the measured Bn*T. The early and late sums follow the
  // straight flanks of the correlation main lobe, 1 - spacing +- error for BPSK and
  // 1 - 3 (spacing -+ error) for BOC(1,1), for an early spacing in chips, so the discriminator
  // stays linear over the whole response. TMBOC takes the combined correlation itself, which is
  // linear only while both taps stay between the peak and the edge of the BOC(6,1) main lobe.
  // A dither adds the same code error noise to both channels. Two channels take the impulse
  // with opposite signs and the response is half their difference, which cancels the bias that
  // the truncation of the words adds to both alike. What the truncation leaves is a small noise
  // floor, which would grow with the run length, so the sum drops the floor that the last
  // quarter of the run shows once the response has died away.
  task automatic measure_bandwidth(bandwidth_run_t run, output real measured);
    real    offset[2] = '{0.0, 0.0};  // NCO phase minus true phase at the interval start
    real    head[2] = '{0.0, 0.0};  // word offsets from the seed, cycles or chips per sample
    real    tail[2] = '{0.0, 0.0};
    real    sum_squares = 0.0;
    real    floor_squares = 0.0;
    real    squares[$];
    real    amplitude = 1048576.0;
    real    spacing_chips = real'(run.early_spacing) * real'(run.code_rate) / 4294967296.0;
    int     seed_word = run.code_loop ? run.code_rate : 32'h0123_4567;
    int     words[2];
    longint open_epoch = 4096;
    update_ready_percent = 100;
    record_ready_percent = 100;
    for (int k = 0; k < run.updates; k++) begin
      int  lag = run_lag(run, open_epoch);
      real mean[2];
      real common = (run.dither > 0.0) ? run.dither * gaussian() : 0.0;
      for (int side = 0; side < 2; side++) begin
        dump_t d = '0;
        real   impulse = (side == 0) ? run.delta : -run.delta;
        real   error;
        real   early;
        real   late;
        mean[side] = interval_mean(offset[side], head[side], tail[side], run.samples, lag);
        error = ((k == run.impulse_at) ? impulse : 0.0) - mean[side] + common;
        d.loop.tcoh_samples = TCOH_SAMPLES_W'(run.samples);
        d.next_tcoh_samples = TCOH_SAMPLES_W'(run.samples);
        d.early_spacing = SPACING_W'(run.early_spacing);
        d.code_len = CHIP_W'(UnlimitedLength);
        d.modulation = modulation_e'(run.modulation);
        d.loop.tcoh_periods = 8'd20;
        d.flags[FLAG_WIPED] = 1'b1;
        d.flags[FLAG_FIRST_OF_TASK] = (k == 0);
        d.flags[FLAG_FIRST_OF_GEN] = (k == 0);
        d.channel = CHAN_W'(5 + side);
        d.task_id = 8'd1;
        d.epoch_time = 48'(open_epoch + longint'(run.samples));
        d.carrier_ratio = 32'h002a_8000;
        if (run.code_loop) begin
          if (run.modulation == 0) begin
            early = 1.0 - spacing_chips + error;
            late  = 1.0 - spacing_chips - error;
          end else if (run.modulation == 1) begin
            early = 1.0 - 3.0 * (spacing_chips - error);
            late  = 1.0 - 3.0 * (spacing_chips + error);
          end else begin
            early = tmboc_correlation(spacing_chips - error);
            late  = tmboc_correlation(spacing_chips + error);
            if (spacing_chips - error < 0.0 || spacing_chips + error < 0.0 ||
                spacing_chips - error > 1.0 / 12.0 || spacing_chips + error > 1.0 / 12.0) begin
              board.errors++;
              $display("ERROR the code error of update %0d leaves the BOC(6,1) main lobe", k);
            end
          end
          if (early <= 0.0 || late <= 0.0) begin
            board.errors++;
            $display("ERROR the code error of update %0d leaves the main lobe", k);
          end
          d.loop.dll_bw = 8'(run.bw);
          d.carrier_freq = 32'h0123_4567;
          d.code_rate = (k == 0) ? seed_word : words[side];
          d.sums[TAP_P] = '{0, 32'(int'(amplitude))};
          d.sums[TAP_E] = '{0, 32'(int'(amplitude * early))};
          d.sums[TAP_L] = '{0, 32'(int'(amplitude * late))};
        end else begin
          d.loop.pll_bw = 8'(run.bw);
          d.loop.fll_bw = 8'(run.fll_bw);
          d.carrier_freq = (k == 0) ? seed_word : words[side];
          d.code_rate = 32'(run.code_rate);
          d.sums[TAP_P] = '{
              32'(int'(amplitude * $sin(TWO_PI * error))),
              32'(int'(amplitude * $cos(TWO_PI * error)))
          };
          d.sums[TAP_E] = '{0, 32'(int'(amplitude / 2))};
          d.sums[TAP_L] = '{0, 32'(int'(amplitude / 2))};
        end
        send(d);
        drain(5000);
        words[side] = run.code_loop ? last_code_word : last_carrier_word;
        offset[side] += head[side] * lag + tail[side] * (run.samples - lag);
        head[side] = tail[side];
        tail[side] = (real'(words[side]) - real'(seed_word)) / 4294967296.0;
      end
      squares.push_back(((mean[0] - mean[1]) / (2.0 * run.delta)) ** 2);
      open_epoch += longint'(run.samples);
    end
    foreach (squares[k]) begin
      sum_squares += squares[k];
      if (k >= 3 * run.updates / 4) floor_squares += squares[k];
    end
    measured = 0.5 * (sum_squares - 4.0 * floor_squares);
  endtask

  // The same carrier run in real arithmetic, with the gains of the reference and ideal
  // discriminators. The FLL sees the change of the mean phase error from the second update on.
  function automatic real linear_carrier_bandwidth(bandwidth_run_t run);
    real    pll_gains[3];
    real    fll_gains[2];
    real    dll_gains[2];
    real    offset = 0.0;
    real    frequency = 0.0;
    real    rate = 0.0;
    real    head = 0.0;
    real    tail = 0.0;
    real    previous = 0.0;
    real    sum_squares = 0.0;
    longint open_epoch = 4096;
    loops_model_gains(run.bw, run.fll_bw, 0, run.samples, 2, 32'h4000_0000, 0, pll_gains,
                      fll_gains, dll_gains);
    for (int k = 0; k < run.updates; k++) begin
      int  lag = run_lag(run, open_epoch);
      real mean = interval_mean(offset, head, tail, run.samples, lag);
      real error = ((k == run.impulse_at) ? run.delta : 0.0) - mean;
      real change = (k == 0) ? 0.0 : error - previous;
      sum_squares += (mean / run.delta) ** 2;
      previous = error;
      rate += pll_gains[2] * error + fll_gains[1] * change;
      frequency += pll_gains[1] * error + fll_gains[0] * change + rate;
      offset += head * lag + tail * (run.samples - lag);
      head = tail;
      tail = frequency + pll_gains[0] * error;
      open_epoch += longint'(run.samples);
    end
    return 0.5 * sum_squares;
  endfunction

  task automatic test_bandwidth(bandwidth_run_t run, string what = "");
    real   measured;
    real   target = real'(run.bw) / 8.0 * real'(run.samples) / 40.92e6;
    int    start_errors = board.errors;
    string name;
    measure_bandwidth(run, measured);
    name = $sformatf(
        "%s noise bandwidth at Bn*T %.4f, %0d samples%s",
        run.code_loop ? "DLL" : "PLL",
        target,
        run.samples,
        what
    );
    $display("%s: measured Bn*T %.5f, ratio %.4f", name, measured, measured / target);
    verdict(name, board.errors == start_errors && measured > 0.97 * target &&
            measured < 1.03 * target);
  endtask

  // PLL with the FLL assist on, against the same loop in real arithmetic. The impulse comes on
  // the second update, so the FLL sees it arrive as well as leave, as it sees noise.
  task automatic test_fll_assisted(int pll_bw, int fll_bw, int samples, int updates);
    real            measured;
    real            expected;
    real            alone;
    real            period = real'(samples) / 40.92e6;
    int             start_errors = board.errors;
    bandwidth_run_t run = carrier_run(pll_bw, fll_bw, samples, updates);
    bandwidth_run_t pll_only = carrier_run(pll_bw, 0, samples, updates);
    run.impulse_at = 1;
    run.delta = 0.1;
    pll_only.impulse_at = 1;
    pll_only.delta = 0.1;
    expected = linear_carrier_bandwidth(run);
    alone = linear_carrier_bandwidth(pll_only);
    measure_bandwidth(run, measured);
    $display(
        "PLL %.1f Hz with FLL %.1f Hz at T = %.0f ms: noise bandwidth %.3f Hz measured, %.3f Hz \
linear model, %.3f Hz without the FLL", real'(pll_bw) / 8.0, real'(fll_bw) / 8.0, period * 1.0e3,
        measured / period, expected / period, alone / period);
    verdict($sformatf("FLL-assisted PLL noise bandwidth, %.0f and %.0f Hz at %.0f ms",
                      real'(pll_bw) / 8.0, real'(fll_bw) / 8.0, period * 1.0e3),
            board.errors == start_errors && measured > 0.97 * expected &&
            measured < 1.03 * expected);
  endtask

  // Noise-free carrier at a constant Doppler rate through a schedule of (N, bw, count, cut)
  // settings, closed with an ideal NCO that applies each update from the start of the next
  // interval. A cut ends the phase with a truncated dump of that many samples, as a RECFG inside
  // an interval does. For every dump the mean phase error of its interval is returned in cycles
  // with its start time, and the error of its new carrier word in Hz against the signal's
  // frequency at the middle of the interval that the word governs.
  task automatic run_trajectory(int channel, int task_id, real rate_hz_s, int samples[$],
                                int bw[$], int counts[$], int cuts[$], output real errors[$],
                                output real starts[$], output real frequency_errors[$]);
    real    doppler_hz = 1000.0;
    real    offset = 0.0;  // NCO minus true phase at the interval start
    longint sample = 0;
    int     word = int'(doppler_hz / 40.92e6 * 4294967296.0);
    int     k = 0;
    errors.delete();
    starts.delete();
    frequency_errors.delete();
    update_ready_percent = 100;
    record_ready_percent = 100;
    foreach (samples[phase]) begin
      for (int n = 0; n < counts[phase]; n++) begin
        dump_t d = '0;
        bit    last = (n == counts[phase] - 1) && (phase + 1 < samples.size());
        bit    truncated = last && cuts[phase] > 0;
        int    length = truncated ? cuts[phase] : samples[phase];
        int    next = last ? samples[phase+1] : samples[phase];
        real   time_s = real'(sample) / 40.92e6;
        real   period = real'(length) / 40.92e6;
        real   middle;
        real   re = 0.0;
        real   im = 0.0;
        real   error;

        // mean phasor of true minus NCO phase over the interval, at 64 points
        for (int p = 0; p < 64; p++) begin
          real t = (real'(p) + 0.5) / 64.0 * period;
          real true_phase = doppler_hz * t + rate_hz_s * (time_s * t + 0.5 * t * t);
          real nco_phase = offset + real'(word) / 4294967296.0 * 40.92e6 * t;
          re += $cos(TWO_PI * (true_phase - nco_phase));
          im += $sin(TWO_PI * (true_phase - nco_phase));
        end
        error = $atan2(im, re) / TWO_PI;
        errors.push_back(error);
        starts.push_back(time_s);

        d.loop.tcoh_samples = TCOH_SAMPLES_W'(samples[phase]);
        d.next_tcoh_samples = TCOH_SAMPLES_W'(next);
        d.early_spacing = SPACING_W'(2);
        d.code_len = CHIP_W'(UnlimitedLength);
        d.loop.tcoh_periods = 8'd1;
        d.loop.pll_bw = 8'(bw[phase]);
        d.flags[FLAG_WIPED] = 1'b1;
        d.flags[FLAG_TRUNCATED] = truncated;
        d.flags[FLAG_FIRST_OF_TASK] = (k == 0);
        d.flags[FLAG_FIRST_OF_GEN] = (n == 0);
        d.channel = CHAN_W'(channel);
        d.task_id = 8'(task_id);
        d.epoch_time = 48'(sample + longint'(length));
        d.carrier_ratio = 32'h002a_8000;
        d.carrier_freq = word;
        d.code_rate = 32'h4000_0000;
        d.sums[TAP_P] = '{32'(int'(1.0e6 * $sin(TWO_PI * error))),
                          32'(int'(1.0e6 * $cos(TWO_PI * error)))};
        d.sums[TAP_E] = '{0, 32'd500000};
        d.sums[TAP_L] = '{0, 32'd500000};
        send(d);
        drain(5000);
        middle = (real'(sample + longint'(length)) + 0.5 * real'(next)) / 40.92e6;
        frequency_errors.push_back(real'(last_carrier_word) * 40.92e6 / 4294967296.0 -
                                   (doppler_hz + rate_hz_s * middle));

        // true phase and NCO phase advance over the interval
        offset += real'(word) / 4294967296.0 * real'(length) -
            (doppler_hz * period + rate_hz_s * (time_s * period + 0.5 * period * period));
        offset -= $floor(offset + 0.5);
        sample += longint'(length);
        word = last_carrier_word;
        k++;
      end
    end
  endtask

  // Largest magnitude of the values whose start lies in [from, to), times scale
  function automatic real largest(real values[$], real starts[$], real from, real to,
                                  real scale = 360.0);
    real result = 0.0;
    foreach (values[n])
    if (starts[n] >= from - 1.0e-9 && starts[n] < to - 1.0e-9) begin
      real magnitude = scale * ((values[n] < 0.0) ? -values[n] : values[n]);
      if (magnitude > result) result = magnitude;
    end
    return result;
  endfunction

  // tcoh 1 -> 20 -> 100 ms with the PLL 10 -> 5 Hz at the second change, 1 g on L1. Every dump
  // within the window after a change must stay inside the envelope of the same run without
  // that change over the same span. With allowance set, the bound also takes the mean error of
  // rate (T_new^2 - T_old^2) / 12 cycles that the first new interval starts with. The loop
  // arithmetic gives that error as approximate, so the bound takes 5% over it. Without it, each
  // change named in the mask gets its own verdict and the scoreboard another, and a change that
  // misses the envelope prints a MISSED line with its figures for the suite runner.
  task automatic test_phase_continuity(bit allowance, bit [1:0] changes);
    localparam real Rate = 51.0;
    localparam real Window = 1.0;
    real errors[$], starts[$], frequencies[$];
    real reference[$], reference_starts[$], reference_frequencies[$];
    real change[2] = '{3.0, 6.0};
    real period[3] = '{0.001, 0.02, 0.1};
    string names[2] = '{
        "carrier phase error within the envelope across tcoh 1 to 20 ms",
        "carrier phase error within the envelope across tcoh 20 to 100 ms and PLL 10 to 5 Hz"
    };
    int start_errors = board.errors;
    int start_checked = board.checked;
    bit ok = 1;
    run_trajectory(20, 31, Rate, '{40920, 818400, 4092000}, '{80, 80, 40}, '{3000, 150, 50},
                   '{0, 0, 0}, errors, starts, frequencies);
    for (int c = 0; c < 2; c++) begin
      real seen;
      real envelope;
      real bound;
      if (!changes[c]) continue;
      if (c == 0)
        run_trajectory(21, 32, Rate, '{40920}, '{80}, '{4000}, '{0}, reference, reference_starts,
                       reference_frequencies);
      else
        run_trajectory(22, 33, Rate, '{40920, 818400}, '{80, 80}, '{3000, 200}, '{0, 0}, reference,
                       reference_starts, reference_frequencies);
      seen = largest(errors, starts, change[c], change[c] + Window);
      envelope = largest(reference, reference_starts, change[c] - Window, change[c] + Window);
      bound = envelope;
      if (allowance)
        bound += 1.05 * 360.0 * Rate * (period[c+1] * period[c+1] - period[c] * period[c]) / 12.0;
      $display("phase continuity: change %0d at %.0f s, largest error %.3f deg in the next %.0f s, \
envelope without the change %.3f deg, bound %.3f deg", c + 1, change[c], seen, Window, envelope,
               bound);
      if (allowance) begin
        if (seen > bound) ok = 0;
      end else begin
        if (seen > bound) $display("MISSED %s: %.3f deg against %.3f deg", names[c], seen, bound);
        verdict(names[c], seen <= bound);
      end
    end
    if (allowance)
      verdict(
          "carrier phase error within the envelope and the specified transient across tcoh 1, 20, 100 ms",
          ok && board.errors == start_errors);
    else
      verdict("every update and record of the continuity runs matches the reference",
              board.errors == start_errors && board.empty() && board.checked > start_checked);
  endtask

  // A bandwidth RECFG whose swap lands one code period (1 ms on L1) into a 20 ms and into a
  // 100 ms interval, at 51 Hz/s, against the same run without the RECFG. The truncated dump's
  // word must carry the signal's frequency at the middle of the new interval to within the
  // reference's frequency envelope and one word LSB. Every dump in the window around the swap
  // must keep its phase error within the reference's envelope plus the mean error that a
  // phase-continuous NCO cannot avoid after a cut of M samples out of N, rate M (N - M) / 2
  // cycles (with M and N in seconds), taken 5% over.
  task automatic test_truncated_swap();
    localparam real Rate = 51.0;
    localparam int Cut = 40920;
    real errors[$], starts[$], frequencies[$];
    real reference[$], reference_starts[$], reference_frequencies[$];
    int start_errors = board.errors;
    bit ok = 1;
    for (int c = 0; c < 2; c++) begin
      real swap;
      real window;
      real interval;
      real seen;
      real envelope;
      real transient;
      real frequency;
      real frequency_envelope;
      int  truncated_index;
      if (c == 0) begin
        // 1 ms for 3 s, 20 ms at 10 Hz, cut 1 ms into the 100th interval, then 5 Hz
        interval = 0.02;
        run_trajectory(23, 34, Rate, '{40920, 818400, 818400}, '{80, 80, 40}, '{3000, 100, 100},
                       '{0, Cut, 0}, errors, starts, frequencies);
        run_trajectory(24, 35, Rate, '{40920, 818400}, '{80, 80}, '{3000, 200}, '{0, 0},
                       reference, reference_starts, reference_frequencies);
        truncated_index = 3000 + 99;
        window = 1.0;
      end else begin
        // 1, 20 and 100 ms, cut 1 ms into the 30th 100 ms interval at 5 Hz, then 4 Hz
        interval = 0.1;
        run_trajectory(25, 36, Rate, '{40920, 818400, 4092000, 4092000}, '{80, 80, 40, 32},
                       '{3000, 150, 30, 30}, '{0, 0, Cut, 0}, errors, starts, frequencies);
        run_trajectory(26, 37, Rate, '{40920, 818400, 4092000}, '{80, 80, 40}, '{3000, 150, 70},
                       '{0, 0, 0}, reference, reference_starts, reference_frequencies);
        truncated_index = 3000 + 150 + 29;
        window = 2.0;
      end
      swap = starts[truncated_index];
      if ($test$plusargs("trace"))
        for (int n = truncated_index - 3; n < truncated_index + 12; n++)
          $display("  dump %0d at %.4f s: phase %.4f deg (reference %.4f), word %.4f Hz off (reference %.4f)",
                   n, starts[n], 360.0 * errors[n], 360.0 * reference[n], frequencies[n],
                   reference_frequencies[n]);
      // the truncated dump's own sums cover the first millisecond only, which starts
      // rate T^2 / 12 cycles off by design, and the loops ignore them
      errors[truncated_index] = 0.0;
      seen = largest(errors, starts, swap - window, swap + window);
      envelope = largest(reference, reference_starts, swap - window, swap + window);
      transient = 360.0 * Rate * (real'(Cut) / 40.92e6) * (interval - real'(Cut) / 40.92e6) / 2.0;
      frequency = frequencies[truncated_index];
      if (frequency < 0.0) frequency = -frequency;
      frequency_envelope = largest(reference_frequencies, reference_starts, swap - window,
                                   swap + window, 1.0);
      $display("truncated swap: %.0f ms interval cut at 1 ms, %.3f s: largest phase error %.3f deg \
within %.0f s, envelope without the RECFG %.3f deg, cut transient %.3f deg; word after the cut \
%.4f Hz off, envelope %.4f Hz", interval * 1.0e3, swap, seen, window, envelope, transient,
               frequency, frequency_envelope);
      if (seen > envelope + 1.05 * transient) ok = 0;
      if (frequency > frequency_envelope + 40.92e6 / 4294967296.0) ok = 0;
    end
    verdict("carrier phase and frequency across a RECFG 1 ms into a 20 ms and a 100 ms interval",
            ok && board.errors == start_errors);
  endtask

  // BOC(1,1) code loop of E1C (40 samples a chip) at early spacings of 0.05 and 0.1 chip. The
  // impulse is as large as the late tap allows within the main lobe, because the response must
  // stand well above the truncation of the code word. As for BPSK, the Bn*T = 0.01 point runs at
  // 10 Hz and T = 1 ms, since at 2.5 Hz and one 4 ms period the word truncation alone moves the
  // figure by several percent.
  task automatic test_boc_spacing();
    int  spacings[2] = '{2, 4};
    real impulses[2] = '{0.2, 0.16};
    foreach (spacings[s]) begin
      bandwidth_run_t runs[3];
      runs[0] = code_run(80, 40920, spacings[s], 3000);
      runs[1] = code_run(80, 818400, spacings[s], 600);
      runs[2] = code_run(200, 818400, spacings[s], 600);
      foreach (runs[r]) begin
        runs[r].modulation = 1;
        runs[r].code_rate = 107374182;
        runs[r].delta = impulses[s];
        test_bandwidth(runs[r], $sformatf(", BOC(1,1), early spacing %.2f chip",
                                          0.025 * real'(spacings[s])));
      end
    end
  endtask

  // TMBOC code loop of the L1C pilot at 40 samples a chip, early spacings of 1 and 2 samples.
  // The stimulus follows the TMBOC correlation, so an impulse must keep both taps between the
  // peak and the edge of the BOC(6,1) main lobe, at most 0.025 and 0.033 chip here. A single
  // response that small stands only a few tens of word LSBs above the truncation of the code
  // word at 20 ms, so each figure is the mean over eight impulses from 0.6 to 0.95 of that
  // limit. The point at 10 Hz and 1 ms is left out because its response would come within a
  // few steps of the DLL quotient, and 31.875 Hz at 1 ms is run in its place.
  task automatic test_tmboc_spacing();
    int spacings[2] = '{1, 2};
    foreach (spacings[s]) begin
      real            spacing_chips = 0.025 * real'(spacings[s]);
      real            limit = spacing_chips;
      bandwidth_run_t runs[3];
      if (1.0 / 12.0 - spacing_chips < limit) limit = 1.0 / 12.0 - spacing_chips;
      runs[0] = code_run(255, 40920, spacings[s], 3000);
      runs[1] = code_run(80, 818400, spacings[s], 600);
      runs[2] = code_run(200, 818400, spacings[s], 600);
      foreach (runs[r]) begin
        real   target = real'(runs[r].bw) / 8.0 * real'(runs[r].samples) / 40.92e6;
        real   lowest = 1.0e9;
        real   highest = 0.0;
        real   sum = 0.0;
        real   mean;
        int    start_errors = board.errors;
        string name;
        runs[r].modulation = 2;
        runs[r].code_rate = 107374182;
        for (int n = 0; n < 8; n++) begin
          real measured;
          runs[r].delta = limit * (0.6 + 0.05 * real'(n));
          measure_bandwidth(runs[r], measured);
          sum += measured / target;
          if (measured / target < lowest) lowest = measured / target;
          if (measured / target > highest) highest = measured / target;
        end
        mean = sum / 8.0;
        name = $sformatf(
            "DLL noise bandwidth at Bn*T %.4f, %0d samples, TMBOC, early spacing %.3f chip",
            target,
            runs[r].samples,
            spacing_chips
        );
        $display("%s: ratio %.4f, mean of 8 impulses from %.4f to %.4f chip, %.4f to %.4f",
                 name, mean, 0.6 * limit, 0.95 * limit, lowest, highest);
        verdict(name, board.errors == start_errors && mean > 0.97 && mean < 1.03);
      end
    end
  endtask

  // Updates taking effect at the next block, at the widest bandwidth field (31.875 Hz) on the
  // shortest interval the specification admits and at 1 ms, and at 10 Hz at 1 ms. With worst set,
  // every update takes effect 1,024 samples late rather than at the block schedule's lag.
  task automatic test_update_lag(bit worst);
    int settings[3][2] = '{'{255, 2046}, '{255, 40920}, '{80, 40920}};
    for (int loop = 0; loop < 2; loop++) begin
      foreach (settings[n]) begin
        int updates = (settings[n][1] == 2046) ? 16000 : 6000;
        bandwidth_run_t run = (loop == 0) ?
            carrier_run(settings[n][0], 0, settings[n][1], updates) :
            code_run(settings[n][0], settings[n][1], 1, updates);
        run.lag = worst ? 1024 : -1;
        if (loop == 1) run.delta = 0.6;
        test_bandwidth(run, worst ? ", lag 1,024 samples" : ", block lag");
      end
    end
    // The 2,046-sample DLL again with a code error noise of 0.01 chip rms common to both
    // channels, which leaves the difference of their responses linear but moves the DLL
    // quotient off the few steps that a noise-free response ends on
    if (!worst) begin
      bandwidth_run_t run = code_run(255, 2046, 1, 16000);
      run.delta = 0.6;
      run.dither = 0.01;
      test_bandwidth(run, ", block lag, 0.01 chip dither");
      run.delta = 0.3;
      test_bandwidth(run, ", block lag, 0.01 chip dither");
    end
  endtask

  // 0.1 rad held constant at 10 Hz and 1 ms, loop open
  task automatic test_small_error();
    int  start_errors = board.errors;
    int  first_word;
    real predicted = 0.0;
    real moved;
    for (int k = 0; k < 50; k++) begin
      dump_t d = '0;
      real   angle = 0.1;
      d.loop.tcoh_samples = TCOH_SAMPLES_W'(40920);
      d.next_tcoh_samples = TCOH_SAMPLES_W'(40920);
      d.early_spacing = SPACING_W'(2);
      d.code_len = CHIP_W'(UnlimitedLength);
      d.loop.pll_bw = 8'd80;
      d.flags[FLAG_WIPED] = 1'b1;
      d.flags[FLAG_FIRST_OF_TASK] = (k == 0);
      d.channel = 6'd9;
      d.task_id = 8'd2;
      d.carrier_freq = 32'h0100_0000;
      d.code_rate = 32'h0400_0000;
      d.sums[TAP_P] = '{32'(int'(1.0e6 * $sin(angle))), 32'(int'(1.0e6 * $cos(angle)))};
      d.sums[TAP_E] = '{0, 32'd1000};
      d.sums[TAP_L] = '{0, 32'd1000};
      send(d);
      drain(5000);
      if (k == 0) first_word = last_carrier_word;
      if (k > 0) predicted += 0.287548 + (k + 1) * 0.0032741;
    end
    moved = real'(last_carrier_word - first_word);
    $display("small error: carrier word moved %.0f LSB over 49 updates, predicted %.2f", moved,
             predicted);
    verdict("0.1 rad at 10 Hz, 1 ms drives the frequency state",
            board.errors == start_errors && moved > predicted - 1.5 && moved < predicted + 1.5);
  endtask

  // Code rate limit. A channel starts at exactly its limit Wmax = min(2^31 - 1, len << 22), the
  // rate of one code period a block, and a DLL error pushes the rate up and then down, or down
  // and then up. A second channel takes the same dumps with a 16,383-chip code, whose limit is
  // 2^31 - 1, so it runs the same state unlimited. Every word must match the reference, and the
  // limited word must be the smaller of the unlimited one and Wmax: held at Wmax while the rate
  // is pushed past it, and back on the unlimited word once the rate falls below, which shows
  // that the state was not limited. The early spacing is 0, so the spacing factor does not
  // depend on the dump's code rate and both channels keep the same state. Lengths 64 and 511
  // have the limit len << 22. At 512 chips the limit is 2^31 - 1, and len << 22 would be 2^31,
  // so that channel starts at 0x7FF0_0000, above 511 << 22, and its word must follow the
  // unlimited one up. It does not start at 2^31 - 1 itself, because there any push up wraps the
  // state C' modulo 2^64 and both words become 1.
  task automatic test_rate_limit();
    int lengths[3] = '{64, 511, 512};
    int starts[3] = '{32'h1000_0000, 32'h7fc0_0000, 32'h7ff0_0000};
    int start_errors = board.errors;
    int start_checked = board.checked;
    bit ok = 1;
    update_ready_percent = 100;
    record_ready_percent = 100;
    foreach (lengths[n]) begin
      longint limit = (longint'(lengths[n]) << 22 > 64'h7fff_ffff) ? 64'h7fff_ffff :
          longint'(lengths[n]) << 22;
      for (int order = 0; order < 2; order++) begin
        int  words[2] = '{starts[n], starts[n]};
        int  risen = 0;
        int  held = 0;
        int  below = 0;
        int  rejoined = 0;
        int  up_limited = 0;
        for (int k = 0; k < 12; k++) begin
          // up then down, or down then up, six updates each
          bit     up = (order == 0) ? (k < 6) : (k >= 6);
          real    early = up ? 0.6 : 0.4;
          longint expected;
          for (int side = 0; side < 2; side++) begin
            dump_t d = '0;
            d.loop.tcoh_samples = TCOH_SAMPLES_W'(1024);
            d.next_tcoh_samples = TCOH_SAMPLES_W'(1024);
            d.loop.tcoh_periods = 8'd1;
            d.loop.dll_bw = 8'd255;
            d.early_spacing = '0;
            d.code_len = CHIP_W'((side == 0) ? lengths[n] : 16383);
            d.modulation = MOD_BPSK;
            d.flags[FLAG_FIRST_OF_TASK] = (k == 0);
            d.flags[FLAG_FIRST_OF_GEN] = (k == 0);
            d.channel = CHAN_W'(40 + side);
            d.task_id = 8'(10 + 2 * n + order);
            d.epoch_time = 48'(longint'(k + 1) * 1024);
            d.carrier_ratio = 32'h0100_0000;
            d.carrier_freq = 32'h0010_0000;
            d.code_rate = words[side];
            d.sums[TAP_P] = '{0, 32'd1000000};
            d.sums[TAP_E] = '{0, 32'(int'(1.0e6 * early))};
            d.sums[TAP_L] = '{0, 32'(int'(1.0e6 * (1.0 - early)))};
            send(d);
            drain(5000);
            words[side] = last_code_word;
          end
          if ($test$plusargs("trace"))
            $display("  len %0d update %0d %s: word %h, unlimited %h", lengths[n], k,
                     up ? "up" : "down", words[0], words[1]);
          expected = (longint'(words[1]) > limit) ? limit : longint'(words[1]);
          if (longint'(words[0]) != expected) begin
            ok = 0;
            $display("ERROR rate limit, len %0d update %0d: word %h, unlimited %h, limit %h",
                     lengths[n], k, words[0], words[1], limit);
          end
          if (up && longint'(words[0]) == limit) held++;
          if (up && words[0] > starts[n]) risen++;
          if (up && longint'(words[1]) > limit) up_limited++;
          if (!up && longint'(words[0]) < limit) below++;
          if ((order == 0) && !up && words[0] == words[1] && longint'(words[1]) < limit) rejoined++;
        end
        $display("rate limit: len %0d, %s: start %h, limit %h, word at the limit %0d of 6 up \
(unlimited above it %0d) and above the start %0d, below the limit %0d of 6 down", lengths[n],
                 (order == 0) ? "up then down" : "down then up", starts[n], limit, held,
                 up_limited, risen, below);
        // below 512 chips the up error would take the word past the limit, which holds it there,
        // and at 512 the word rises past 511 << 22
        if (lengths[n] < 512 && (held == 0 || up_limited == 0)) ok = 0;
        if (lengths[n] >= 512 && risen == 0) ok = 0;
        if (below == 0) ok = 0;
        // after the limit the unlimited state brings the word back below it
        if (order == 0 && rejoined == 0) ok = 0;
      end
    end
    verdict("code rate word limited to min(2^31 - 1, len << 22) from a start at the limit",
            ok && board.errors == start_errors && board.empty() && board.checked > start_checked);
  endtask

  // Code rate saturation

  localparam int WordTop = 32'h7fff_ffff;
  localparam longint StateTop = 64'sh7fff_ffff_ffff_ffff;
  localparam longint StateBottom = 64'sh8000_0000_0000_0000;

  dump_t ordinary_dumps[$];
  int    ordinary_sent;
  int    stepped_sent;
  bit    mixing = 1'b0;

  // While mixing, every 16th stepped dump is followed by one of an ordinary channel
  task automatic interleave_ordinary();
    stepped_sent++;
    if (mixing && stepped_sent % 16 == 0 && ordinary_sent < ordinary_dumps.size()) begin
      send(ordinary_dumps[ordinary_sent]);
      ordinary_sent++;
    end
  endtask

  // Outputs checked and mismatched since a case started, for its verdict line
  function automatic string tally(int start_checked, int start_errors);
    return $sformatf("%0d outputs, %0d mismatched", board.checked - start_checked,
                     board.errors - start_errors);
  endfunction

  function automatic logic [7:0] legal_bandwidth(int bw, int samples);
    while (longint'(bw) * samples > 163680000) bw = bw >> 1;
    return 8'(bw);
  endfunction

  // A channel whose dumps carry the words of its own last update, as the correlator's do
  class SteppedChannel;
    int          channel;
    int          task_id;
    int          code_len;
    int          early_spacing;
    int          ratio;
    int          carrier_word;
    int          code_word;
    int          samples;
    int          previous_samples;
    int          updates;
    longint      epoch;
    real         phase;
    generation_t generation;

    function new(int channel, int task_id, int code_len, int early_spacing, int ratio,
                 int carrier_word, int code_word, int samples);
      this.channel = channel;
      this.task_id = task_id;
      this.code_len = code_len;
      this.early_spacing = early_spacing;
      this.ratio = ratio;
      this.carrier_word = carrier_word;
      this.code_word = code_word;
      this.samples = samples;
      this.previous_samples = samples;
      this.updates = 0;
      this.epoch = 4096;
      this.phase = 0.0;
      this.generation = '0;
    endfunction
  endclass

  // One update of a stepped channel. The prompt turns by rotation cycles over the interval, and
  // the early and late taps, one chip apart, see code_error chips, so e_d is about
  // code_error times 2^16. A new interval length opens a generation, as a RECFG swap does.
  task automatic step(SteppedChannel ch, int next_samples, real rotation, real code_error,
                      int pll_bw, int fll_bw, int dll_bw);
    dump_t d = '0;
    real   amplitude = 1.0e6;
    int    widest = (next_samples > ch.samples) ? next_samples : ch.samples;
    bit    new_generation = (ch.updates == 0) || (ch.samples != ch.previous_samples);
    ch.phase += rotation;
    ch.phase -= $floor(ch.phase);
    ch.epoch += longint'(ch.samples);
    if (new_generation) ch.generation++;
    d.loop.tcoh_samples = TCOH_SAMPLES_W'(ch.samples);
    d.next_tcoh_samples = TCOH_SAMPLES_W'(next_samples);
    d.loop.pll_bw = legal_bandwidth(pll_bw, widest);
    d.loop.fll_bw = legal_bandwidth(fll_bw, widest);
    d.loop.dll_bw = legal_bandwidth(dll_bw, widest);
    d.early_spacing = SPACING_W'(ch.early_spacing);
    d.code_len = CHIP_W'(ch.code_len);
    d.modulation = MOD_BPSK;
    d.carrier_ratio = ch.ratio;
    d.carrier_freq = ch.carrier_word;
    d.code_rate = ch.code_word;
    d.flags[FLAG_WIPED] = 1'b1;
    d.flags[FLAG_FIRST_OF_TASK] = (ch.updates == 0);
    d.flags[FLAG_FIRST_OF_GEN] = new_generation;
    d.sums[TAP_P] = '{
        32'(int'(amplitude * $sin(TWO_PI * ch.phase))),
        32'(int'(amplitude * $cos(TWO_PI * ch.phase)))
    };
    d.sums[TAP_E] = '{0, 32'(int'(amplitude * (0.5 + code_error)))};
    d.sums[TAP_L] = '{0, 32'(int'(amplitude * (0.5 - code_error)))};
    d.epoch_time = 48'(ch.epoch);
    d.generation = ch.generation;
    d.task_id = 8'(ch.task_id);
    d.channel = CHAN_W'(ch.channel);
    send(d);
    ch.carrier_word = last_carrier_word;
    ch.code_word = last_code_word;
    ch.previous_samples = ch.samples;
    ch.samples = next_samples;
    ch.updates++;
    if ($test$plusargs("trace"))
      $display("  channel %0d update %0d: N %0d, e_d %0d, carrier %h, code %h, C %h", ch.channel,
               ch.updates, d.loop.tcoh_samples, last_dll_error, last_carrier_word,
               last_code_word, loops_model_code_state(ch.channel));
    interleave_ordinary();
  endtask

  // DLL pushes at the top of the range, on codes of 1,023 and 600 chips at two samples a chip
  // reseeded 255 words below 2^31 - 1 or at it, with bandwidth codes 252 to 255. Over one code
  // period T(e_d, k1) carries the word past 2^31 - 1 while C stays below 2^63. Over 100 periods
  // a smaller error lets T(e_d, k2) take C itself to 2^63 - 1 after a few updates. Then the
  // error turns. The word must stay at 2^31 - 1 once pushed past it and fall on every update
  // after the turn.
  task automatic test_rate_saturation_dll();
    int lengths[2] = '{1023, 600};
    int starts[2] = '{32'h7fff_ff00, 32'h7fff_ffff};
    int start_errors = board.errors;
    int start_checked = board.checked;
    int case_index = 0;
    bit ok = 1;
    update_ready_percent = 100;
    record_ready_percent = 100;
    board.shown = 0;
    foreach (lengths[n]) begin
      foreach (starts[s]) begin
        for (int path = 0; path < 2; path++) begin
          bit  integral = (path == 1);
          int  pushes = integral ? 12 : 6;
          int  samples = (integral ? 200 : 2) * lengths[n];
          real error = integral ? 0.03 : 0.2;
          int  held = 0;
          int  saturated = 0;
          int  fell = 0;
          for (int bw = 252; bw <= 255; bw++) begin
            SteppedChannel ch = new(32 + case_index % 8, 100 + case_index, lengths[n], 1, 0,
                                    32'h0100_0000, starts[s], samples);
            int previous = starts[s];
            case_index++;
            for (int k = 0; k < pushes + 6; k++) begin
              step(ch, samples, 0.0, (k < pushes) ? error : -error, 0, 0, bw);
              if (k < pushes && ch.code_word == WordTop) held++;
              if (k < pushes && loops_model_code_state(ch.channel) == StateTop) saturated++;
              if (k >= pushes && ch.code_word < previous) fell++;
              previous = ch.code_word;
            end
          end
          $display("rate saturation: len %0d, start %h, DLL %s: word at 2^31 - 1 on %0d of %0d \
pushes, C at 2^63 - 1 on %0d, word fell on %0d of 24 updates after the turn", lengths[n],
                   starts[s], integral ? "integral over 100 periods" : "proportional",
                   held, 4 * pushes, saturated, fell);
          if (held == 0 || fell != 24) ok = 0;
          if (!integral && held != 4 * pushes) ok = 0;
          if (integral && saturated == 0) ok = 0;
          if (!integral && starts[s] == 32'h7fff_ff00 && saturated != 0) ok = 0;
        end
      end
    end
    drain(20000);
    verdict($sformatf(
            "code rate word held at 2^31 - 1 under DLL pushes and falling after the turn (%s)",
            tally(start_checked, start_errors)), ok && board.errors == start_errors && board.empty());
  endtask

  // Carrier aiding at the top. A 1,023-chip code at two samples a chip rides a carrier swept up
  // by the FLL, with the carrier_ratio of 20.46 Mcps on 1,176.45 MHz and no DLL error, so
  // dW times carrier_ratio takes C past 2^63. The sweep then turns while a DLL error still
  // pushes up, so C must come down from 2^63 - 1 by the aiding, with the word held by
  // T(e_d, k1). Once the DLL error turns as well, the word must fall on every update.
  task automatic test_rate_saturation_aiding_top();
    SteppedChannel ch = new(42, 140, 1023, 1, 32'h0473_c1ab, 32'h0100_0000, 32'h7fff_ff00, 40920);
    int start_errors = board.errors;
    int start_checked = board.checked;
    int saturated_at = -1;
    int held = 0;
    int left_at = -1;
    int fell = 0;
    int previous = ch.code_word;
    board.shown = 0;
    for (int k = 0; k < 72; k++) begin
      real    rotation = (k < 24) ? 0.3 : -0.3;
      real    error = (k < 24) ? 0.0 : (k < 48) ? 0.02 : -0.05;
      longint state;
      step(ch, 40920, rotation, error, 80, 255, 255);
      state = loops_model_code_state(ch.channel);
      if (k < 24 && saturated_at < 0 && state == StateTop) saturated_at = k;
      if (k < 24 && ch.code_word == WordTop) held++;
      if (k >= 24 && left_at < 0 && state < StateTop) left_at = k;
      if (k >= 48 && ch.code_word < previous) fell++;
      previous = ch.code_word;
    end
    drain(20000);
    $display("rate saturation, aiding at the top: C at 2^63 - 1 from update %0d, word at 2^31 - 1 \
on %0d of 24 updates of the sweep up, C below 2^63 - 1 from update %0d, word fell on %0d of the \
last 24 updates to %h", saturated_at + 1, held, left_at + 1, fell, ch.code_word);
    verdict($sformatf("carrier aiding takes C to 2^63 - 1 and back down (%s)",
                      tally(start_checked, start_errors)),
            board.errors == start_errors && board.empty() && saturated_at >= 0 && held > 0 &&
            left_at == 24 && fell == 24);
  endtask

  // Carrier aiding at the bottom. Only the aiding can take C to -2^63, because the DLL moves it
  // by at most about 1,200 words an update. So a 1,023-chip code at 40 samples a chip gets a
  // carrier_ratio of 0xFFFF_FFFF, and the FLL sweeps the carrier down by half the sample rate,
  // building the rate on 1 ms intervals and running on 100 ms, with a DLL error that pulls down
  // as well. The word clamps to 1 and C must stop at -2^63. The sweep then turns on 1 ms
  // intervals while the DLL error still pulls down, so the first rising update adds the aiding
  // to a DLL sum already held at -2^63. The error then turns, the sweep climbs on 100 ms, and
  // the word must stay 1 until C has climbed back from exactly -2^63.
  task automatic test_rate_saturation_aiding_bottom();
    localparam int Short = 40920;
    localparam int Long = 4092000;
    SteppedChannel ch = new(30, 90, 1023, 20, 32'hffff_ffff, 32'h0100_0000, 32'h0666_6666, Short);
    int start_errors = board.errors;
    int start_checked = board.checked;
    int phase = 0;
    int in_phase = 0;
    int bottom_at = -1;
    int at_bottom = 0;
    int held = 0;
    int rising = 0;
    int left_at = -1;
    int risen = 0;
    board.shown = 0;
    while (risen < 3 && ch.updates < 3000) begin
      int     next = Long;
      real    rotation = 0.45;
      real    error = 0.2;
      int     previous_carrier = ch.carrier_word;
      int     previous_code = ch.code_word;
      longint state;
      case (phase)
        0: begin
          rotation = -0.45;
          error = -0.2;
          next = (in_phase == 299) ? Long : Short;
        end
        1: begin
          rotation = -0.45;
          error = -0.2;
          next = (at_bottom == 3) ? Short : Long;
        end
        2: begin
          if (rising < 20) error = -0.2;
          next = (in_phase == 599) ? Long : Short;
        end
        default: ;
      endcase
      step(ch, next, rotation, error, 0, 255, 255);
      in_phase++;
      state = loops_model_code_state(ch.channel);

      if (state == StateBottom && bottom_at < 0) bottom_at = ch.updates;
      if (bottom_at >= 0 && left_at < 0) begin
        if (ch.code_word == 1) held++;
        else left_at = ch.updates;
      end
      if (phase == 1 && state == StateBottom) at_bottom++;
      if (phase == 2 && int'(ch.carrier_word - previous_carrier) > 0) rising++;
      if (left_at >= 0 && ch.code_word > previous_code) risen++;

      // next phase
      if ((phase == 0 && in_phase == 300) || (phase == 1 && at_bottom == 4) ||
          (phase == 2 && in_phase == 600)) begin
        phase++;
        in_phase = 0;
      end
    end
    drain(20000);
    $display("rate saturation, aiding at the bottom: C at -2^63 from update %0d, word 1 on %0d \
updates from then, carrier rising on %0d updates of the turn, word left 1 at update %0d and rose \
on %0d, %0d updates in all", bottom_at, held, rising, left_at, risen, ch.updates);
    verdict($sformatf("carrier aiding takes C to -2^63 and back up (%s)",
                      tally(start_checked, start_errors)),
            board.errors == start_errors && board.empty() && bottom_at > 0 &&
            left_at > bottom_at && held == left_at - bottom_at && rising > 20 && risen == 3);
  endtask

  // The saturation cases with ordinary channels between their dumps, and the ordinary dumps run
  // again alone, which must give the same updates and records
  task automatic test_rate_saturation();
    nco_update_t mixed_updates[$];
    record_t     mixed_records[$];
    int          start_errors;
    int          interleaved;
    bit          same;
    ordinary_dumps.delete();
    for (int n = 0; n < 160; n++) begin
      int    channel = OrdinaryFirst + n % OrdinaryCount;
      dump_t d = random_dump(channel, 60 + channel);
      if (n < OrdinaryCount) d.flags[FLAG_FIRST_OF_TASK] = 1'b1;
      ordinary_dumps.push_back(d);
    end
    captured_updates.delete();
    captured_records.delete();
    ordinary_sent = 0;
    stepped_sent = 0;
    mixing = 1'b1;

    test_rate_saturation_dll();
    test_rate_saturation_aiding_top();
    test_rate_saturation_aiding_bottom();

    // ordinary channels alone
    mixing = 1'b0;
    interleaved = ordinary_sent;
    start_errors = board.errors;
    while (ordinary_sent < ordinary_dumps.size()) begin
      send(ordinary_dumps[ordinary_sent]);
      ordinary_sent++;
    end
    drain(20000);
    mixed_updates = captured_updates;
    mixed_records = captured_records;
    captured_updates.delete();
    captured_records.delete();
    foreach (ordinary_dumps[n]) send(ordinary_dumps[n]);
    drain(20000);
    same = mixed_updates.size() == ordinary_dumps.size() &&
        captured_updates.size() == mixed_updates.size() &&
        captured_records.size() == mixed_records.size();
    foreach (mixed_updates[n]) if (same && captured_updates[n] !== mixed_updates[n]) same = 0;
    foreach (mixed_records[n]) if (same && captured_records[n] !== mixed_records[n]) same = 0;
    $display("rate saturation: %0d dumps of %0d ordinary channels, %0d of them between %0d \
stepped dumps, give %0d updates and %0d records alone and %0d and %0d mixed",
             ordinary_dumps.size(), OrdinaryCount, interleaved, stepped_sent,
             captured_updates.size(), captured_records.size(), mixed_updates.size(),
             mixed_records.size());
    verdict("ordinary channels bit-identical beside the saturation cases",
            same && interleaved > 0 && board.errors == start_errors && board.empty());
  endtask

  initial begin
    string table_path;
    if (!$value$plusargs("table=%s", table_path)) table_path = "dv/unit/loops/loop_gain_table.csv";
    loops_model_init(table_path);
    repeat (3) @(posedge core_clk);
    core_rst_n <= 1'b1;
    @(posedge core_clk);

    // The half-chip DLL and the phase continuity run alone, each as its own suite entry
    // plusargs match by prefix, so the longer name is tested first
    if ($test$plusargs("continuity_transient")) begin
      test_phase_continuity(1'b1, 2'b11);
    end else if ($test$plusargs("continuity_100ms")) begin
      test_phase_continuity(1'b0, 2'b10);
    end else if ($test$plusargs("continuity")) begin
      test_phase_continuity(1'b0, 2'b01);
    end else if ($test$plusargs("dll_spacing")) begin
      test_bandwidth(code_run(80, 40920, 1, 3000), ", early and late half a chip apart");
      test_bandwidth(code_run(80, 818400, 1, 600), ", early and late half a chip apart");
      test_bandwidth(code_run(200, 818400, 1, 600), ", early and late half a chip apart");
    end else if ($test$plusargs("boc_spacing")) begin
      test_boc_spacing();
    end else if ($test$plusargs("tmboc_spacing")) begin
      test_tmboc_spacing();
    end else if ($test$plusargs("update_lag_worst")) begin
      test_update_lag(1'b1);
    end else if ($test$plusargs("update_lag")) begin
      test_update_lag(1'b0);
    end else if ($test$plusargs("truncated_swap")) begin
      test_truncated_swap();
    end else begin
      test_table_readback();
      test_random(3000);
      test_burst();
      test_records_off();
      test_reset_mid_traffic();
      test_small_error();
      test_rate_limit();
      if (!$test$plusargs("no_rate_saturation")) test_rate_saturation();
      test_bandwidth(carrier_run(80, 0, 40920, 3000));
      test_bandwidth(carrier_run(80, 0, 818400, 600));
      test_bandwidth(carrier_run(200, 0, 818400, 600));
      test_bandwidth(code_run(80, 40920, 2, 3000));
      test_bandwidth(code_run(80, 818400, 2, 600));
      test_bandwidth(code_run(200, 818400, 2, 600));
      test_fll_assisted(80, 40, 40920, 3000);
      test_fll_assisted(80, 40, 818400, 600);
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle watchdog, longer for the lag and TMBOC runs of about 20 to 40 million clocks
  initial begin
    int limit = ($test$plusargs("update_lag") || $test$plusargs("tmboc_spacing")) ?
        60_000_000 : 20_000_000;
    repeat (limit) @(posedge core_clk);
    $display("ERROR watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
