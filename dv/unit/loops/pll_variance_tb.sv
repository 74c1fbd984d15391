// Closed-loop PLL phase-error variance run of ppy_loops at dump rate
module pll_variance_tb;
  import ppy_pkg::*;

  `include "ppy_tb_rng.svh"

  localparam int NUM_CHANNELS = 48;
  localparam real TWO_PI = 6.283185307179586;
  localparam real PI = 3.141592653589793;
  localparam real TWO_32 = 4294967296.0;
  localparam real SAMPLE_RATE = 40.92e6;

  // L5Q pilot, secondary code wiped, 20 code periods a dump
  localparam int CODE_LEN = 10230;
  localparam int TCOH_PERIODS = 20;
  localparam int TCOH_SAMPLES = 818400;
  localparam longint INTERVAL_CHIPS = longint'(CODE_LEN) * TCOH_PERIODS;
  localparam real CHIPS_PER_SAMPLE = 0.25;
  localparam real CARRIER_CYCLES_PER_CHIP = 115.0;
  localparam int CHIP_RATE_WORD = 32'h4000_0000;
  localparam int CARRIER_RATIO = 37347541;
  localparam int EARLY_SPACING = 2;
  localparam int VERY_EARLY_SPACING = 4;
  localparam real SAMPLES_PER_CHIP = 4.0;

  localparam int PLL_BW = 80;

  // Front-end noise in 4-bit sample levels, one component
  localparam real SAMPLE_SIGMA = 5.0;

  localparam int NUM_POINTS = 8;
  localparam longint CHUNK_SAMPLES = 16384;

  // A 2 Hz DLL closed on the code error, then the code held aligned with the DLL off
  localparam real CN0_POINTS[NUM_POINTS] = '{25.0, 30.0, 25.0, 30.0, 25.0, 30.0, 25.0, 30.0};
  localparam real RATE_POINTS[NUM_POINTS] = '{0.0, 0.0, -1.0, -1.0, 0.0, 0.0, -1.0, -1.0};
  localparam int DLL_POINTS[NUM_POINTS] = '{16, 16, 16, 16, 0, 0, 0, 0};
  localparam bit HOLD_POINTS[NUM_POINTS] = '{0, 0, 0, 0, 1, 1, 1, 1};

  logic core_clk = 1'b0;
  logic core_rst_n = 1'b0;
  logic corr_loops_dump_valid = 1'b0;
  logic loops_corr_dump_ready;
  dump_t corr_loops_dump = '0;
  logic loops_mgr_update_valid;
  nco_update_t loops_mgr_update;
  logic loops_host_record_valid;
  record_t loops_host_record;

  always #1 core_clk = !core_clk;

  ppy_loops #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .core_clk                 (core_clk),
      .core_rst_n               (core_rst_n),
      .host_loops_update_records(1'b1),
      .corr_loops_dump_valid    (corr_loops_dump_valid),
      .loops_corr_dump_ready    (loops_corr_dump_ready),
      .corr_loops_dump          (corr_loops_dump),
      .loops_mgr_update_valid   (loops_mgr_update_valid),
      .mgr_loops_update_ready   (1'b1),
      .loops_mgr_update         (loops_mgr_update),
      .loops_host_record_valid  (loops_host_record_valid),
      .host_loops_record_ready  (1'b1),
      .loops_host_record        (loops_host_record)
  );

  nco_update_t updates[$];
  int pll_errors[$];

  always @(posedge core_clk) begin
    if (core_rst_n && loops_mgr_update_valid) updates.push_back(loops_mgr_update);
    if (core_rst_n && loops_host_record_valid && loops_host_record.rtype == REC_UPDATE)
      pll_errors.push_back(int'(loops_host_record.payload[95:64]));
  end

  // Carrier table gain and noise power per sample
  int cos_table[32] = '{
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
  int sin_table[32] = '{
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
  real table_gain;
  real table_power;

  // Tap offsets in chips (replica minus prompt) and the noise mixing matrix
  real tap_offset[NUM_TAPS];
  real mixing[NUM_TAPS][NUM_TAPS];

  ppy_tb_rng rng;
  longint unsigned run_seed;
  int errors = 0;
  int log_file;

  function automatic real triangle(real x);
    real magnitude = (x < 0.0) ? -x : x;
    return (magnitude >= 1.0) ? 0.0 : 1.0 - magnitude;
  endfunction

  function automatic void setup_constants();
    real correlation[NUM_TAPS][NUM_TAPS];
    real slice;
    table_gain  = 0.0;
    table_power = 0.0;
    for (int i = 0; i < 32; i++) begin
      real angle = TWO_PI * (real'(i) + 0.5) / 32.0;
      table_gain += real'(cos_table[i]) * $cos(angle) + real'(sin_table[i]) * $sin(angle);
      table_power += real'(cos_table[i] * cos_table[i] + sin_table[i] * sin_table[i]);
    end

    // Each table entry covers 1/32 cycle of phase, which averages the phasor by sinc(pi/32).
    slice = PI / 32.0;
    table_gain = table_gain / 32.0 * $sin(slice) / slice;
    table_power = table_power / 32.0;

    tap_offset[TAP_VE] = real'(VERY_EARLY_SPACING) / SAMPLES_PER_CHIP;
    tap_offset[TAP_E] = real'(EARLY_SPACING) / SAMPLES_PER_CHIP;
    tap_offset[TAP_P] = 0.0;
    tap_offset[TAP_L] = -real'(EARLY_SPACING) / SAMPLES_PER_CHIP;
    tap_offset[TAP_VL] = -real'(VERY_EARLY_SPACING) / SAMPLES_PER_CHIP;

    // Cholesky factor of the tap noise correlation
    for (int i = 0; i < NUM_TAPS; i++)
    for (int j = 0; j < NUM_TAPS; j++) begin
      correlation[i][j] = triangle(tap_offset[i] - tap_offset[j]);
      mixing[i][j] = 0.0;
    end
    for (int i = 0; i < NUM_TAPS; i++)
    for (int j = 0; j <= i; j++) begin
      real total = correlation[i][j];
      for (int k = 0; k < j; k++) total -= mixing[i][k] * mixing[j][k];
      mixing[i][j] = (i == j) ? $sqrt(total) : total / mixing[j][j];
    end
  endfunction

  // Signal trajectory of one point
  real cn0_dbhz;
  real doppler_hz;
  real doppler_rate;
  int dll_bw;
  bit hold_code;
  real carrier_start;
  real code_start;
  longint start_sample;

  function automatic real true_carrier(real sample);
    real t = (sample - real'(start_sample)) / SAMPLE_RATE;
    return carrier_start + doppler_hz * t + 0.5 * doppler_rate * t * t;
  endfunction

  function automatic real true_frequency(real sample);
    real t = (sample - real'(start_sample)) / SAMPLE_RATE;
    return (doppler_hz + doppler_rate * t) / SAMPLE_RATE;
  endfunction

  // Code phase in chips, relative to the chip count base_chips
  function automatic real true_code(real sample, longint base_chips);
    return code_start + CHIPS_PER_SAMPLE * (sample - real'(start_sample)) - real'(base_chips) +
        (true_carrier(sample) - carrier_start) / CARRIER_CYCLES_PER_CHIP;
  endfunction

  // Sum of exp(j 2 pi (true - NCO)) over n samples from first
  task automatic carrier_sum(longint first, longint count, longint phase, int word, inout real re,
                             inout real im);
    while (count > 0) begin
      longint n = (count > CHUNK_SAMPLES) ? CHUNK_SAMPLES : count;
      real half = real'(n - 1) / 2.0;
      real centre = real'(first) + half;
      real error = true_carrier(centre) - (real'(phase) + real'(word) * half) / TWO_32;
      real slope = true_frequency(centre) - real'(word) / TWO_32;
      real dirichlet = real'(n);
      if (slope > 1.0e-12 || slope < -1.0e-12)
        dirichlet = $sin(PI * real'(n) * slope) / $sin(PI * slope);
      re += dirichlet * $cos(TWO_PI * error);
      im += dirichlet * $sin(TWO_PI * error);
      phase += n * longint'(word);
      first += n;
      count -= n;
    end
  endtask

  function automatic logic [ACC_W-1:0] to_sum(real value);
    if (value >= 2147483647.0 || value <= -2147483648.0) begin
      errors++;
      $display("ERROR sum %.0f outside 32 bits", value);
      return '0;
    end
    return ACC_W'(longint'(value));
  endfunction

  task automatic send(dump_t d);
    @(negedge core_clk);
    while (!loops_corr_dump_ready) @(negedge core_clk);
    corr_loops_dump_valid = 1'b1;
    corr_loops_dump = d;
    @(negedge core_clk);
    corr_loops_dump_valid = 1'b0;
  endtask

  task automatic wait_update(output nco_update_t update, output int pll_error);
    int waited = 0;
    while ((updates.size() == 0 || pll_errors.size() == 0) && waited < 10000) begin
      @(posedge core_clk);
      waited++;
    end
    if (updates.size() == 0 || pll_errors.size() == 0) begin
      errors++;
      $display("ERROR no NCO update within 10000 clocks");
      $display("0 passed, 1 failed");
      $fatal(1, "loops unit stalled");
    end
    update = updates.pop_front();
    pll_error = pll_errors.pop_front();
  endtask

  // One tracking segment: settle then measure, one log line per update
  task automatic run_segment(int point, int segment, int total_updates);
    int channel = 2 + point;
    int task_id = 1 + (point * 37 + segment) % 255;
    longint epoch = start_sample;
    longint carrier_phase = 0;
    longint code_phase = 0;
    longint base_chips = 0;
    longint switch_sample = start_sample;
    int carrier_word_old;
    int code_word_old;
    int carrier_word;
    int code_word;
    real initial_doppler = doppler_hz + 2.0;
    real amplitude_per_sample = SAMPLE_SIGMA * $sqrt(
        2.0 * (10.0 ** (cn0_dbhz / 10.0)) / SAMPLE_RATE
    );

    carrier_word = int'(longint'(initial_doppler / SAMPLE_RATE * TWO_32));
    code_word = CHIP_RATE_WORD + int'((longint'(carrier_word) * longint'(CARRIER_RATIO)) >>> 32);
    carrier_word_old = carrier_word;
    code_word_old = code_word;

    for (int k = 0; k < total_updates; k++) begin
      longint first_end;
      longint closing;
      longint count;
      longint target = INTERVAL_CHIPS <<< 32;
      longint carrier_mid;
      longint code_mid;
      real middle;
      real phase_error;
      real code_error;
      real re = 0.0;
      real im = 0.0;
      real noise_sigma;
      real amplitude;
      real white_i[NUM_TAPS];
      real white_q[NUM_TAPS];
      real noise_i[NUM_TAPS];
      real noise_q[NUM_TAPS];
      real prompt_angle;
      dump_t d = '0;
      nco_update_t update;
      int pll_error;

      // Closing epoch from the code NCO, old words up to the block switch
      first_end = (switch_sample > epoch) ? switch_sample : epoch;
      if (code_phase + (first_end - epoch) * longint'(code_word_old) >= target) begin
        closing = epoch + (target - code_phase + longint'(code_word_old) - 1) /
            longint'(code_word_old);
        first_end = closing;
      end else begin
        longint left = target - code_phase - (first_end - epoch) * longint'(code_word_old);
        closing = first_end + (left + longint'(code_word) - 1) / longint'(code_word);
      end
      count  = closing - epoch;

      // Carrier and code NCO state at the interval centre
      middle = (real'(epoch) + real'(closing) - 1.0) / 2.0;
      if (middle < real'(first_end)) begin
        phase_error = true_carrier(middle) -
            (real'(carrier_phase) + real'(carrier_word_old) * (middle - real'(epoch))) / TWO_32;
        code_error = true_code(middle, base_chips) -
            (real'(code_phase) + real'(code_word_old) * (middle - real'(epoch))) / TWO_32;
      end else begin
        carrier_mid = carrier_phase + (first_end - epoch) * longint'(carrier_word_old);
        code_mid = code_phase + (first_end - epoch) * longint'(code_word_old);
        phase_error = true_carrier(middle) -
            (real'(carrier_mid) + real'(carrier_word) * (middle - real'(first_end))) / TWO_32;
        code_error = true_code(middle, base_chips) -
            (real'(code_mid) + real'(code_word) * (middle - real'(first_end))) / TWO_32;
      end

      // Carrier sum over the interval
      carrier_sum(epoch, first_end - epoch, carrier_phase, carrier_word_old, re, im);
      carrier_phase += (first_end - epoch) * longint'(carrier_word_old);
      carrier_sum(first_end, closing - first_end, carrier_phase, carrier_word, re, im);
      carrier_phase += (closing - first_end) * longint'(carrier_word);
      // A held code sits exactly on the NCO, which leaves the prompt at full power.
      if (hold_code) code_error = 0.0;
      code_phase += (first_end - epoch) * longint'(code_word_old) +
          (closing - first_end) * longint'(code_word) - target;
      base_chips += INTERVAL_CHIPS;

      // Five taps, correlated noise
      noise_sigma = SAMPLE_SIGMA * $sqrt(real'(count) * table_power);
      amplitude   = amplitude_per_sample * table_gain;
      for (int t = 0; t < NUM_TAPS; t++) begin
        white_i[t] = rng.gauss();
        white_q[t] = rng.gauss();
      end
      for (int t = 0; t < NUM_TAPS; t++) begin
        real scale = amplitude * triangle(code_error - tap_offset[t]);
        noise_i[t] = 0.0;
        noise_q[t] = 0.0;
        for (int s = 0; s <= t; s++) begin
          noise_i[t] += mixing[t][s] * white_i[s];
          noise_q[t] += mixing[t][s] * white_q[s];
        end
        d.sums[t].i = to_sum(scale * re + noise_sigma * noise_i[t]);
        d.sums[t].q = to_sum(scale * im + noise_sigma * noise_q[t]);
      end
      prompt_angle = $atan2(real'($signed(d.sums[TAP_P].q)), real'($signed(d.sums[TAP_P].i))) /
          TWO_PI;

      // Dump as the correlator writes it
      d.carrier_freq = (closing > first_end) ? carrier_word : carrier_word_old;
      d.code_rate = (closing > first_end) ? code_word : code_word_old;
      d.loop.tcoh_samples = TCOH_SAMPLES_W'(TCOH_SAMPLES);
      d.next_tcoh_samples = TCOH_SAMPLES_W'(TCOH_SAMPLES);
      d.early_spacing = SPACING_W'(EARLY_SPACING);
      d.code_len = CHIP_W'(CODE_LEN);
      d.loop.tcoh_periods = TCOH_W'(TCOH_PERIODS);
      d.loop.pll_bw = BW_W'(PLL_BW);
      d.loop.fll_bw = '0;
      d.loop.dll_bw = BW_W'(dll_bw);
      d.carrier_ratio = CARRIER_RATIO;
      d.flags[FLAG_WIPED] = 1'b1;
      d.flags[FLAG_FIRST_OF_TASK] = (k == 0);
      d.flags[FLAG_FIRST_OF_GEN] = (k == 0);
      d.epoch_time = TIME_W'(closing);
      d.generation = GEN_W'(point * 256 + segment);
      d.task_id = TASK_W'(task_id);
      d.channel = CHAN_W'(channel);
      send(d);
      wait_update(update, pll_error);

      if (update.channel != d.channel || update.task_id != d.task_id ||
          update.dump_block != closing[TIME_W-1:10]) begin
        errors++;
        $display("ERROR update %0d addressed to channel %0d task %0d block %0d", k, update.channel,
                 update.task_id, update.dump_block);
      end

      $fdisplay(log_file, "u %0d %0d %0d %.9f %.6f %0d %.9f %.6f %.6f %0d", point, segment, k,
                phase_error, code_error, pll_error, prompt_angle, noise_i[TAP_P], noise_q[TAP_P],
                count);

      // The new words apply from the first sample of the next block
      carrier_word_old = (closing > first_end) ? carrier_word : carrier_word_old;
      code_word_old = (closing > first_end) ? code_word : code_word_old;
      carrier_word = update.carrier_freq;
      code_word = update.code_rate;
      switch_sample = (longint'(update.dump_block) + 1) <<< 10;
      epoch = closing;
    end
  endtask

  initial begin
    string path;
    int segments;
    int segment_updates;
    int point_mask;

    if (!$value$plusargs("out=%s", path)) path = "pll_variance.log";
    if (!$value$plusargs("segments=%d", segments)) segments = 40;
    if (!$value$plusargs("updates=%d", segment_updates)) segment_updates = 2250;
    if (!$value$plusargs("points=%h", point_mask)) point_mask = 'hff;
    if (!$value$plusargs("seed=%d", run_seed)) run_seed = 1;
    log_file = $fopen(path, "w");
    if (log_file == 0) $fatal(1, "cannot open %s", path);
    setup_constants();

    $fdisplay(log_file, "setup tcoh_s %.6f pll_bw_hz %.3f sample_sigma %.2f",
              real'(TCOH_SAMPLES) / SAMPLE_RATE, real'(PLL_BW) / 8.0, SAMPLE_SIGMA);
    $fdisplay(log_file, "setup table_gain %.6f table_power %.6f", table_gain, table_power);
    $fdisplay(log_file, "setup segments %0d segment_updates %0d", segments, segment_updates);

    repeat (3) @(posedge core_clk);
    core_rst_n <= 1'b1;
    @(posedge core_clk);

    for (int point = 0; point < NUM_POINTS; point++) begin
      if (!point_mask[point]) continue;
      cn0_dbhz = CN0_POINTS[point];
      doppler_rate = RATE_POINTS[point];
      dll_bw = DLL_POINTS[point];
      hold_code = HOLD_POINTS[point];
      $fdisplay(log_file, "point %0d cn0 %.1f rate %.3f dll_bw_hz %.3f code_held %0d", point,
                cn0_dbhz, doppler_rate, real'(dll_bw) / 8.0, hold_code);

      // Every segment is a new task with its own noise stream and start, so segments are
      // independent and their variances serve as batch means.
      for (int segment = 0; segment < segments; segment++) begin
        rng = new(run_seed * 64'h1_0000_0001 + longint'(point) * 64'h1_0000 + longint'(segment));
        doppler_hz = 1234.5 + 100.0 * rng.uniform();
        carrier_start = rng.uniform();
        code_start = 0.1 * rng.uniform() - 0.05;
        start_sample = 41_943_040 + longint'(rng.below(1024));
        run_segment(point, segment, segment_updates);
      end
    end

    $fdisplay(log_file, "end errors %0d", errors);
    $fclose(log_file);
    if (errors != 0) $fatal(1, "%0d stimulus or protocol errors", errors);
    $display("pll variance run: %0d segments of %0d updates a point written to %s", segments,
             segment_updates, path);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (2_000_000_000) @(posedge core_clk);
    $fatal(1, "watchdog expired");
  end

endmodule
