// Unit testbench of the secondary sync unit
module tb_sec_sync;
  import ppy_pkg::*;

  localparam int NUM_CHANNELS = 48;
  localparam int MAX_BITS = 2048;
  localparam int LONG_SLOT = 640;
  localparam int SHORT_REGION = 128;

  // Clock, reset and watchdog
  logic core_clk = 1'b0;
  logic core_rst_n = 1'b1;
  always #2 core_clk = ~core_clk;

  // A falling edge is needed for the asynchronous reset to take effect
  initial #1 core_rst_n = 1'b0;

  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = 64'd50_000_000;
  always @(posedge core_clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("FAIL watchdog: no finish after %0d clocks", cycle);
      $display("0 passed, 1 failed");
      $finish;
    end
  end

  // DUT ports
  logic                                 corr_sync_prompt_valid;
  epoch_prompt_t                        corr_sync_prompt;
  logic                                 mgr_sync_job_valid;
  logic                                 sync_mgr_job_ready;
  sync_job_t                            mgr_sync_job;
  logic                                 sync_mgr_long_busy;
  logic                                 sync_mgr_result_valid;
  logic                                 mgr_sync_result_ready;
  sync_result_t                         sync_mgr_result;
  logic                                 sync_code_read_valid;
  logic                                 code_sync_read_ready;
  logic          [SECONDARY_ADDR_W-1:0] sync_code_read_addr;
  logic                                 code_sync_read_data_valid;
  logic          [          WORD_W-1:0] code_sync_read_data;
  logic                                 sync_host_record_valid;
  logic                                 host_sync_record_ready;
  record_t                              sync_host_record;

  ppy_sec_sync #(.NUM_CHANNELS(NUM_CHANNELS)) u_dut (.*);

  // Knobs
  int code_ready_percent = 70;
  int code_latency_max = 6;
  int result_ready_percent = 60;
  int failures = 0;
  int checks = 0;

  function automatic void fail(string message);
    failures++;
    $display("FAIL @%0d %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // Code memory: in-order responses after a random latency
  logic [WORD_W-1:0] code_words[SECONDARY_WORDS];
  typedef struct {
    longint unsigned   due;
    logic [WORD_W-1:0] data;
  } response_t;
  response_t responses[$];
  longint unsigned last_due = 0;

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      code_sync_read_ready      <= 1'b0;
      code_sync_read_data_valid <= 1'b0;
      responses.delete();
    end else begin
      code_sync_read_data_valid <= 1'b0;
      if (responses.size() > 0 && responses[0].due <= cycle) begin
        code_sync_read_data_valid <= 1'b1;
        code_sync_read_data       <= responses[0].data;
        void'(responses.pop_front());
      end
      if (sync_code_read_valid && code_sync_read_ready) begin
        longint unsigned due = cycle + 1 + longint'($urandom_range(code_latency_max));
        if (due <= last_due) due = last_due + 1;
        last_due = due;
        responses.push_back('{due, code_words[sync_code_read_addr]});
      end
      code_sync_read_ready <= ($urandom_range(99) < code_ready_percent);
    end
  end

  always @(posedge core_clk) begin
    mgr_sync_result_ready  <= ($urandom_range(99) < result_ready_percent);
    host_sync_record_ready <= ($urandom_range(99) < result_ready_percent);
  end

  // One SYNC job with its stimulus and expected result
  class sync_trial;
    int id;
    int channel;
    int task_id;
    int generation;
    int prompt_generation;
    int len;
    int k;
    int slot;
    bit code[];
    int prompts[];
    longint unsigned first_time;
    int sent;
    bit accepted;
    bit result_seen;
    bit record_seen;
    int rtl_delay;
    bit rtl_polarity;
    longint rtl_peak;
    longint rtl_second;

    int expected_delay;
    bit expected_polarity;
    longint expected_peak;
    longint expected_second;
    longint correlation[];

    function new(int id, int channel, int task_id, int len, int k, int slot);
      this.id = id;
      this.channel = channel;
      this.task_id = task_id;
      this.len = len;
      this.k = k;
      this.slot = slot;
      generation = 0;
      prompt_generation = 0;
      code = new[len];
      prompts = new[len * k];
    endfunction

    function void random_code();
      foreach (code[i]) code[i] = 1'($urandom_range(1));
    endfunction

    function int sign(int bit_index);
      return code[bit_index] ? -1 : 1;
    endfunction
  endclass

  // Reference model from the arithmetic section: scale, fold, correlate, pick
  class sync_model;
    // A job counts prompts of its task, the first one only with the job's
    // generation and later ones with any generation
    static function bit counts(sync_trial trial, int task_id, int generation);
      if (trial == null || !trial.accepted || trial.sent >= trial.prompts.size()) return 0;
      if ((task_id & 8'hff) != trial.task_id) return 0;
      return trial.sent > 0 || (generation & 16'hffff) == trial.generation;
    endfunction

    static function int scale(int prompt);
      int shifted = prompt >>> 8;
      if (shifted > 32767) return 32767;
      if (shifted < -32768) return -32768;
      return shifted;
    endfunction

    static function void run(sync_trial trial);
      longint folded[] = new[trial.len];
      longint peak = 0;
      longint second = 0;
      trial.correlation = new[trial.len];
      foreach (folded[j]) folded[j] = 0;
      foreach (trial.prompts[n]) folded[n%trial.len] += scale(trial.prompts[n]);
      trial.expected_delay = 0;
      trial.expected_polarity = 0;
      for (int delay = 0; delay < trial.len; delay++) begin
        longint sum = 0;
        longint magnitude;
        for (int j = 0; j < trial.len; j++) begin
          sum += folded[j] * trial.sign((j + delay) % trial.len);
        end
        trial.correlation[delay] = sum;
        magnitude = (sum < 0) ? -sum : sum;
        if (magnitude > peak) begin
          second = peak;
          peak = magnitude;
          trial.expected_delay = delay;
          trial.expected_polarity = (sum < 0);
        end else if (magnitude > second) begin
          second = magnitude;
        end
      end
      trial.expected_peak   = peak;
      trial.expected_second = second;
    endfunction
  endclass

  // Scoreboard state, one job per channel
  sync_trial active[NUM_CHANNELS];
  int completed = 0;
  int rate_out = 0;

  function automatic void write_code(sync_trial trial);
    for (int i = 0; i < trial.len; i++) begin
      code_words[2*trial.slot+i/64][i%64] = trial.code[i];
    end
  endfunction

  function automatic void finish_trial(sync_trial trial);
    if (!(trial.result_seen && trial.record_seen)) return;
    completed++;
    if (rate_out != 0) begin
      $fdisplay(rate_out, "%0d %0d %0d %0d %0d", trial.id, trial.rtl_delay, trial.rtl_polarity,
                trial.rtl_peak, trial.rtl_second);
    end
    if (active[trial.channel] == trial) active[trial.channel] = null;
  endfunction

  // Result and record monitors
  always @(posedge core_clk) begin
    if (core_rst_n && sync_mgr_result_valid && mgr_sync_result_ready) begin
      int channel;
      sync_trial trial;
      channel = int'(sync_mgr_result.channel);
      trial   = (channel < NUM_CHANNELS) ? active[channel] : null;
      if (trial == null || !trial.accepted || trial.sent < trial.prompts.size()) begin
        fail($sformatf("result for channel %0d without a finished job", channel));
      end else begin
        check(!trial.result_seen, $sformatf("second result for trial %0d", trial.id));
        check(int'(sync_mgr_result.task_id) == trial.task_id, $sformatf("trial %0d task", trial.id
              ));
        check(int'(sync_mgr_result.delay) == trial.expected_delay, $sformatf(
              "trial %0d delay %0d, expected %0d",
              trial.id,
              sync_mgr_result.delay,
              trial.expected_delay
              ));
        check(sync_mgr_result.polarity == trial.expected_polarity, $sformatf(
              "trial %0d polarity", trial.id));
        check(
            longint'(sync_mgr_result.peak) == trial.expected_peak, $sformatf(
            "trial %0d peak %0d, expected %0d", trial.id, sync_mgr_result.peak, trial.expected_peak
            ));
        check(longint'(sync_mgr_result.second_peak) == trial.expected_second, $sformatf(
              "trial %0d second %0d, expected %0d",
              trial.id,
              sync_mgr_result.second_peak,
              trial.expected_second
              ));
        trial.result_seen = 1;
        trial.rtl_delay = int'(sync_mgr_result.delay);
        trial.rtl_polarity = sync_mgr_result.polarity;
        trial.rtl_peak = longint'(sync_mgr_result.peak);
        trial.rtl_second = longint'(sync_mgr_result.second_peak);
        finish_trial(trial);
      end
    end
  end

  always @(posedge core_clk) begin
    if (core_rst_n && sync_host_record_valid && host_sync_record_ready) begin
      int channel;
      sync_trial trial;
      channel = int'(sync_host_record.channel);
      trial   = (channel < NUM_CHANNELS) ? active[channel] : null;
      if (trial == null || !trial.accepted || trial.sent < trial.prompts.size()) begin
        fail($sformatf("record for channel %0d without a finished job", channel));
      end else begin
        logic [PAYLOAD_W-1:0] payload;
        payload = '0;
        payload[10:0] = SEC_LEN_W'(trial.expected_delay);
        payload[16] = trial.expected_polarity;
        payload[31:24] = 8'(trial.task_id);
        payload[95:64] = 32'(trial.expected_peak);
        payload[159:128] = 32'(trial.expected_second);
        check(!trial.record_seen, $sformatf("second record for trial %0d", trial.id));
        check(
            sync_host_record.rtype == REC_SYNC && sync_host_record.generation == '0
              && sync_host_record.seq == '0 && sync_host_record.flags == '0,
            $sformatf("trial %0d record header", trial.id));
        check(sync_host_record.sample_time == TIME_W'(trial.first_time), $sformatf(
              "trial %0d record time %0d, expected %0d",
              trial.id,
              sync_host_record.sample_time,
              trial.first_time
              ));
        check(sync_host_record.payload == payload, $sformatf("trial %0d record payload", trial.id));
        trial.record_seen = 1;
        finish_trial(trial);
      end
    end
  end

  task automatic idle_inputs();
    corr_sync_prompt_valid = 1'b0;
    mgr_sync_job_valid     = 1'b0;
  endtask

  // Drivers run between clock edges: inputs change at the falling edge, and
  // a ready read there is the value sampled at the next rising edge.
  task automatic send_job(int channel, int task_id, int generation, int len, int k, int slot,
                          bit cancel);
    sync_job_t job;
    bit taken;
    job.cancel         = cancel;
    job.channel        = channel_t'(channel);
    job.task_id        = task_t'(task_id);
    job.generation     = generation_t'(generation);
    job.sec_slot       = SEC_SLOT_W'(slot);
    job.sec_len        = SEC_LEN_W'(len);
    job.k_periods      = 3'(k);
    mgr_sync_job_valid = 1'b1;
    mgr_sync_job       = job;
    do begin
      taken = sync_mgr_job_ready;
      @(negedge core_clk);
    end while (!taken);
    mgr_sync_job_valid = 1'b0;
  endtask

  task automatic start_trial(sync_trial trial);
    write_code(trial);
    sync_model::run(trial);
    if (active[trial.channel] != null) fail("tb: channel busy at start");
    active[trial.channel] = trial;
    send_job(trial.channel, trial.task_id, trial.generation, trial.len, trial.k, trial.slot, 0);
    trial.accepted = 1;
  endtask

  // Cancels are only sent while the channel has no result on the ports
  task automatic cancel_channel(int channel);
    send_job(channel, 0, 0, 2, 1, 0, 1);
    active[channel] = null;
  endtask

  longint unsigned epoch_clock[NUM_CHANNELS];

  task automatic send_prompt(int channel, int task_id, int generation, int value);
    epoch_prompt_t prompt;
    prompt.channel    = channel_t'(channel);
    prompt.task_id    = task_t'(task_id);
    prompt.generation = generation_t'(generation);
    prompt.prompt_i = value;
    epoch_clock[channel] += 40920;
    prompt.epoch_time      = TIME_W'(epoch_clock[channel] + longint'(channel));
    corr_sync_prompt_valid = 1'b1;
    corr_sync_prompt       = prompt;
    @(negedge core_clk);
    corr_sync_prompt_valid = 1'b0;
  endtask

  // Sends the trial's next prompt and notes the time of its first one
  task automatic next_prompt(sync_trial trial);
    if (trial.sent == 0) trial.first_time = epoch_clock[trial.channel] + 40920 + trial.channel;
    send_prompt(trial.channel, trial.task_id, trial.prompt_generation, trial.prompts[trial.sent]);
    trial.sent++;
  endtask

  // A prompt outside the planned stimulus. The model decides whether the
  // channel's job counts it, and a counted one becomes the job's next prompt.
  task automatic send_extra_prompt(int channel, int task_id, int generation, int value);
    sync_trial trial = (channel < NUM_CHANNELS) ? active[channel] : null;
    if (sync_model::counts(trial, task_id, generation)) begin
      trial.prompts[trial.sent] = value;
      trial.prompt_generation   = generation;
      sync_model::run(trial);
      next_prompt(trial);
    end else begin
      send_prompt(channel, task_id, generation, value);
    end
  endtask

  // A prompt of the job's task with an older generation than the job's
  task automatic send_stale_prompt(sync_trial trial);
    int generation = (trial.generation - 1 - int'($urandom_range(3))) & 16'hffff;
    send_extra_prompt(trial.channel, trial.task_id, generation, $urandom());
  endtask

  task automatic wait_clocks(int clocks);
    repeat (clocks) @(negedge core_clk);
  endtask

  task automatic wait_done(sync_trial trial, longint unsigned limit);
    longint unsigned start = cycle;
    while (!(trial.result_seen && trial.record_seen) && cycle - start < limit) @(negedge core_clk);
    check(trial.result_seen && trial.record_seen, $sformatf(
          "trial %0d (channel %0d, length %0d, K %0d) finished: job state %0d, engine %0d",
          trial.id,
          trial.channel,
          trial.len,
          trial.k,
          u_dut.job_state_q[trial.channel],
          u_dut.engine_busy
          ));
  endtask

  task automatic reset_dut();
    core_rst_n = 1'b0;
    idle_inputs();
    wait_clocks(3);
    core_rst_n = 1'b1;
    @(negedge core_clk);
    foreach (active[channel]) active[channel] = null;
  endtask

  // Random prompts spanning saturation, large and noise-like values
  function automatic int random_prompt();
    case ($urandom_range(
        9
    ))
      0: return $urandom();
      1: return $urandom_range(1) ? 32'sh7fffffff : 32'sh80000000;
      2, 3: return int'($urandom_range(2 * 8_000_000)) - 8_000_000;
      default: return int'($urandom_range(2 * 40_000)) - 40_000;
    endcase
  endfunction

  // Signal-like prompts: a * s[(n + delta) mod len] plus noise
  function automatic void fill_signal(sync_trial trial, int amplitude, int noise, int delta,
                                      bit negative);
    foreach (trial.prompts[n]) begin
      int value = amplitude * trial.sign((n + delta) % trial.len);
      if (negative) value = -value;
      trial.prompts[n] = value + int'($urandom_range(2 * noise)) - noise;
    end
  endfunction

  int next_id = 0;

  function automatic sync_trial new_trial(int channel, int len, int k);
    sync_trial trial;
    int slot = (len > SHORT_REGION) ? LONG_SLOT : channel;
    trial = new(next_id, channel, int'($urandom_range(255)), len, k, slot);
    trial.generation = int'($urandom_range(16'hffff));
    trial.prompt_generation = trial.generation;
    next_id++;
    trial.random_code();
    return trial;
  endfunction

  // Runs a set of trials concurrently: prompts round robin over the channels,
  // one every gap clocks, with foreign prompts mixed in
  task automatic run_concurrent(sync_trial trials[$], int gap, bit foreign);
    sync_trial running[$];
    int index = 0;
    foreach (trials[i]) begin
      start_trial(trials[i]);
      running.push_back(trials[i]);
    end
    while (running.size() > 0) begin
      sync_trial trial;
      index = index % running.size();
      trial = running[index];
      if (trial.sent < trial.prompts.size()) begin
        // older generations before the start, and swaps that raise the
        // generation during accumulation
        if (trial.sent == 0 && $urandom_range(2) == 0) send_stale_prompt(trial);
        if (trial.sent > 0 && $urandom_range(15) == 0) begin
          trial.prompt_generation = (trial.prompt_generation + 1) & 16'hffff;
        end
        next_prompt(trial);
        index++;
      end else begin
        running.delete(index);
      end
      if (foreign && $urandom_range(3) == 0) begin
        int channel = $urandom_range(63);
        int task_id = (channel < NUM_CHANNELS && active[channel] != null)
            ? (active[channel].task_id + 1) % 256 : $urandom_range(
            255
        );
        send_extra_prompt(channel, task_id, $urandom_range(16'hffff), $urandom());
      end
      // Sustained prompts stay at least three clocks apart, the pool's rate for
      // a read-modify-write; the burst test covers back-to-back prompts.
      wait_clocks(2 + $urandom_range(gap));
    end
    foreach (trials[i]) wait_done(trials[i], 2_000_000);
  endtask

  // Bit-exact random jobs
  task automatic test_random(int rounds);
    for (int round = 0; round < rounds; round++) begin
      sync_trial trials[$];
      int count = $urandom_range(1, 12);
      bit long_used = 0;
      for (int i = 0; i < count; i++) begin
        int channel;
        int len;
        sync_trial trial;
        do
        channel = $urandom_range(NUM_CHANNELS - 1);
        while (active[channel] != null || channel_used(
            trials, channel
        ));
        case ($urandom_range(
            9
        ))
          0: len = long_used ? 128 : $urandom_range(129, MAX_SEC_LEN / 4);
          1: len = $urandom_range(2, 17);
          2: len = 128;
          3: len = 16 * $urandom_range(1, 8);
          default: len = $urandom_range(2, 128);
        endcase
        if (len > SHORT_REGION) long_used = 1;
        trial = new_trial(channel, len, $urandom_range(1, 7));
        if ($urandom_range(1)) foreach (trial.prompts[n]) trial.prompts[n] = random_prompt();
        else
          fill_signal(trial, $urandom_range(20_000), $urandom_range(1, 60_000), $urandom_range(
                      len - 1), 1'($urandom_range(1)));
        trials.push_back(trial);
      end
      run_concurrent(trials, $urandom_range(1, 6), 1);
    end
  endtask

  function automatic bit channel_used(sync_trial trials[$], int channel);
    foreach (trials[i]) if (trials[i].channel == channel) return 1;
    return 0;
  endfunction

  // Tied peaks at delays 0 and len - 1: prompts s[n] + s[n - 1] give
  // R(0) = R(len - 1) = len + C(1), and s[n] - s[n - 1] gives R(0) = -R(len - 1)
  task automatic test_tied_peaks();
    int lengths[4] = '{20, 25, 100, 1800};
    foreach (lengths[l]) begin
      for (int variant = 0; variant < 2; variant++) begin
        sync_trial trial;
        int tries = 0;
        do begin
          trial = new_trial(3 + l, lengths[l], 1);
          foreach (trial.prompts[n]) begin
            int previous = (n + trial.len - 1) % trial.len;
            int bits = variant == 0 ? trial.sign(
                n
            ) + trial.sign(
                previous
            ) : trial.sign(
                n
            ) - trial.sign(
                previous
            );
            trial.prompts[n] = bits * 256 * 1000;
          end
          sync_model::run(trial);
          tries++;
        end while (!tie_is_peak(
            trial
        ) && tries < 50);
        check(tie_is_peak(trial), $sformatf("tb: tied code found for length %0d", trial.len));
        check(trial.expected_delay == 0 && trial.expected_second == trial.expected_peak, $sformatf(
              "model tie rule for length %0d", trial.len));
        run_single(trial, 2);
      end
    end
  endtask

  function automatic bit tie_is_peak(sync_trial trial);
    longint top = trial.correlation[0] < 0 ? -trial.correlation[0] : trial.correlation[0];
    longint last = trial.correlation[trial.len-1];
    if (last < 0) last = -last;
    if (top != last || top == 0) return 0;
    for (int delay = 1; delay < trial.len - 1; delay++) begin
      longint value = trial.correlation[delay] < 0 ? -trial.correlation[delay]
                                                    : trial.correlation[delay];
      if (value >= top) return 0;
    end
    return 1;
  endfunction

  task automatic run_single(sync_trial trial, int gap);
    sync_trial trials[$];
    trials.push_back(trial);
    run_concurrent(trials, gap, 0);
  endtask

  // Waits until the engine works on a channel
  task automatic wait_engine(int channel);
    longint unsigned start = cycle;
    while (!(u_dut.engine_busy && int'(u_dut.engine_channel) == channel) && cycle - start < 100000)
      @(negedge core_clk);
    check(u_dut.engine_busy && int'(u_dut.engine_channel) == channel, $sformatf(
          "engine started on channel %0d", channel));
  endtask

  // Cancels in accumulation and in correlation, each followed by a new long job
  task automatic test_cancel();
    sync_trial trial;
    sync_trial replacement;

    // Long job cancelled mid-accumulation
    trial = new_trial(5, 1800, 2);
    fill_signal(trial, 3000, 20000, 77, 0);
    start_trial(trial);
    check(sync_mgr_long_busy, "long busy the clock after a long job");
    repeat (1000) begin
      next_prompt(trial);
      wait_clocks($urandom_range(3));
    end
    cancel_channel(5);
    check(!sync_mgr_long_busy, "long busy released by the cancel");
    replacement = new_trial(9, 1500, 1);
    fill_signal(replacement, 3000, 20000, 1234, 1);
    run_single(replacement, 3);
    check(!trial.result_seen, "no result after a cancel in accumulation");

    // Long job cancelled mid-correlation
    trial = new_trial(11, 1800, 1);
    fill_signal(trial, 3000, 20000, 5, 0);
    start_trial(trial);
    while (trial.sent < trial.prompts.size()) begin
      next_prompt(trial);
      wait_clocks($urandom_range(3));
    end
    wait_engine(11);
    wait_clocks(20000);
    check(u_dut.engine_busy && sync_mgr_long_busy, "long job still correlating");
    cancel_channel(11);
    check(!sync_mgr_long_busy && !u_dut.engine_busy,
          "spare regions and engine freed by the cancel");
    replacement = new_trial(12, 1800, 1);
    fill_signal(replacement, 3000, 20000, 1799, 0);
    run_single(replacement, 2);
    check(!trial.result_seen, "no result after a cancel in correlation");

    // Short job cancelled mid-correlation, then restarted on the same channel
    trial = new_trial(20, 128, 1);
    fill_signal(trial, 3000, 20000, 64, 0);
    start_trial(trial);
    while (trial.sent < trial.prompts.size()) next_prompt(trial);
    wait_engine(20);
    wait_clocks(300);
    cancel_channel(20);
    replacement = new_trial(20, 100, 3);
    fill_signal(replacement, 3000, 20000, 99, 1);
    run_single(replacement, 1);
    check(!trial.result_seen, "no result after a short cancel");
  endtask

  // Long busy spans the whole long job, and a start replaces a running job
  task automatic test_long_busy();
    sync_trial trial = new_trial(30, 300, 1);
    sync_trial replacement;
    bit formed = 0;
    fill_signal(trial, 4000, 10000, 3, 0);
    check(!sync_mgr_long_busy, "long busy low before the job");
    start_trial(trial);
    while (trial.sent < trial.prompts.size()) begin
      check(sync_mgr_long_busy, "long busy during accumulation");
      next_prompt(trial);
    end
    while (!(trial.result_seen && trial.record_seen)) begin
      if (!formed) check(sync_mgr_long_busy, "long busy until the result is formed");
      if (u_dut.engine_done) formed = 1;
      @(negedge core_clk);
    end
    wait_clocks(2);
    check(!sync_mgr_long_busy, "long busy low after the result");

    // Replacement: a new start on a channel mid-accumulation
    trial = new_trial(31, 40, 2);
    fill_signal(trial, 4000, 10000, 7, 0);
    start_trial(trial);
    repeat (30) next_prompt(trial);
    active[31]  = null;
    replacement = new_trial(31, 64, 1);
    fill_signal(replacement, 4000, 10000, 9, 1);
    run_single(replacement, 2);
    check(!trial.result_seen, "no result from a replaced job");
  endtask

  // The channel's task changes under a job: foreign-task prompts are ignored
  // and the job waits until it is cancelled and restarted with the new task
  task automatic test_task_change();
    sync_trial trial = new_trial(40, 25, 2);
    sync_trial replacement;
    fill_signal(trial, 4000, 10000, 11, 0);
    start_trial(trial);
    repeat (20) next_prompt(trial);
    repeat (200) begin
      send_extra_prompt(40, (trial.task_id + 1) % 256, trial.generation, $urandom());
      wait_clocks(2);
    end
    wait_clocks(2000);
    check(!trial.result_seen && !trial.record_seen, "no result while the task differs");
    check(int'(u_dut.job_state_q[40]) == 1, "job waits in accumulation");
    cancel_channel(40);
    replacement = new_trial(40, 25, 2);
    replacement.task_id = (trial.task_id + 1) % 256;
    fill_signal(replacement, 4000, 10000, 24, 1);
    run_single(replacement, 1);
  endtask

  // A job starts at the first prompt of its task that carries the job's
  // generation. Older and newer generations before it are ignored, also in
  // the clock of the job, and later prompts count whatever their generation.
  task automatic test_generation_start();
    sync_trial trial = new_trial(33, 20, 2);
    epoch_prompt_t prompt;
    fill_signal(trial, 4000, 10000, 6, 0);
    start_trial(trial);
    repeat (4) begin
      send_stale_prompt(trial);
      wait_clocks(3);
    end
    send_extra_prompt(33, trial.task_id, (trial.generation + 1) & 16'hffff, $urandom());
    wait_clocks(3);
    send_extra_prompt(33, (trial.task_id + 1) % 256, trial.generation, $urandom());
    wait_clocks(3);

    // swaps during accumulation, one of them to an older generation
    repeat (10) next_prompt(trial);
    trial.prompt_generation = (trial.generation + 1) & 16'hffff;
    repeat (10) next_prompt(trial);
    trial.prompt_generation = (trial.generation - 7) & 16'hffff;
    repeat (5) next_prompt(trial);
    trial.prompt_generation = (trial.generation + 2) & 16'hffff;
    while (trial.sent < trial.prompts.size()) next_prompt(trial);
    wait_done(trial, 100000);

    // Generation 0 after 0xffff, with the older prompt in the clock of the job
    trial = new_trial(34, 25, 1);
    trial.generation = 0;
    trial.prompt_generation = 0;
    fill_signal(trial, 4000, 10000, 17, 1);
    write_code(trial);
    sync_model::run(trial);
    active[34] = trial;
    epoch_clock[34] += 40920;
    prompt.channel         = 6'd34;
    prompt.task_id         = task_t'(trial.task_id);
    prompt.generation      = 16'hffff;
    prompt.prompt_i        = $urandom();
    prompt.epoch_time      = TIME_W'(epoch_clock[34] + 34);
    corr_sync_prompt_valid = 1'b1;
    corr_sync_prompt       = prompt;
    send_job(34, trial.task_id, trial.generation, trial.len, trial.k, trial.slot, 0);
    corr_sync_prompt_valid = 1'b0;
    trial.accepted = 1;
    send_stale_prompt(trial);
    while (trial.sent < trial.prompts.size()) begin
      next_prompt(trial);
      wait_clocks(1);
    end
    wait_done(trial, 100000);
  endtask

  // A prompt in the same clock as the job counts for it, and a full burst of
  // NUM_CHANNELS back-to-back prompts loses nothing
  task automatic test_same_clock_and_burst();
    sync_trial trials[$];
    sync_trial trial = new_trial(2, 10, 1);
    epoch_prompt_t prompt;
    fill_signal(trial, 4000, 10000, 4, 0);
    write_code(trial);
    sync_model::run(trial);
    active[2] = trial;
    trial.first_time = epoch_clock[2] + 40920 + 2;
    epoch_clock[2] += 40920;
    prompt.channel         = 6'd2;
    prompt.task_id         = task_t'(trial.task_id);
    prompt.generation      = generation_t'(trial.generation);
    prompt.prompt_i        = trial.prompts[0];
    prompt.epoch_time      = TIME_W'(trial.first_time);
    corr_sync_prompt_valid = 1'b1;
    corr_sync_prompt       = prompt;
    send_job(2, trial.task_id, trial.generation, trial.len, trial.k, trial.slot, 0);
    corr_sync_prompt_valid = 1'b0;
    trial.accepted = 1;
    trial.sent = 1;
    while (trial.sent < trial.prompts.size()) next_prompt(trial);
    wait_done(trial, 100000);

    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      trial = new_trial(channel, 40, 2);
      fill_signal(trial, 4000, 10000, channel % 40, channel[0]);
      trials.push_back(trial);
    end
    foreach (trials[i]) start_trial(trials[i]);
    for (int n = 0; n < 80; n++) begin
      foreach (trials[i]) next_prompt(trials[i]);
      wait_clocks(10240 - NUM_CHANNELS);
    end
    foreach (trials[i]) wait_done(trials[i], 200000);
  endtask

  // Core reset with jobs in every phase, then a job in the first clock after it
  task automatic test_reset();
    sync_trial trials[$];
    sync_trial trial;
    for (int channel = 0; channel < 6; channel++) begin
      trial = new_trial(channel, channel == 0 ? 900 : 60, 1);
      fill_signal(trial, 4000, 10000, 13, 0);
      trials.push_back(trial);
    end
    foreach (trials[i]) start_trial(trials[i]);
    foreach (trials[i]) begin
      int stop = (i < 3) ? trials[i].prompts.size() : trials[i].prompts.size() / 2;
      while (trials[i].sent < stop) next_prompt(trials[i]);
    end
    wait_clocks(50);
    core_rst_n = 1'b0;
    @(negedge core_clk);
    check(!sync_mgr_job_ready && !sync_mgr_result_valid && !sync_host_record_valid,
          "ports quiet in reset");
    wait_clocks(2);
    foreach (active[channel]) active[channel] = null;
    core_rst_n = 1'b1;
    trial = new_trial(0, 1000, 1);
    fill_signal(trial, 4000, 10000, 500, 1);
    check(!sync_mgr_long_busy, "long busy cleared by reset");
    run_single(trial, 2);
    wait_clocks(1000);
    foreach (trials[i]) check(!trials[i].result_seen, "no result from before the reset");
  endtask

  // Rate mode: trials from a file written by the NumPy script
  task automatic run_rate(string in_name, string out_name, int gap);
    int in_file = $fopen(in_name, "r");
    sync_trial pending[$];
    sync_trial running[$];
    bit at_end = 0;
    int index = 0;
    if (in_file == 0) begin
      fail($sformatf("cannot open %s", in_name));
      return;
    end
    rate_out = $fopen(out_name, "w");
    while (!at_end || running.size() > 0) begin
      // Fill free channels from the file
      while (!at_end && pending.size() == 0) begin
        int id, len, k, count;
        logic [MAX_BITS-1:0] code;
        count = $fscanf(in_file, "%d %d %d %h", id, len, k, code);
        if (count != 4) begin
          at_end = 1;
        end else begin
          sync_trial trial = new(id, 0, id % 256, len, k, 0);
          foreach (trial.code[i]) trial.code[i] = code[i];
          foreach (trial.prompts[n]) begin
            if ($fscanf(in_file, "%d", trial.prompts[n]) != 1) fail("short prompt line");
          end
          pending.push_back(trial);
        end
      end
      while (pending.size() > 0 && place_trial(
          pending[0], running
      )) begin
        start_trial(pending[0]);
        void'(pending.pop_front());
      end

      // Prompts round robin
      if (running.size() == 0) begin
        @(negedge core_clk);
      end else begin
        sync_trial trial;
        index = index % running.size();
        trial = running[index];
        if (trial.sent < trial.prompts.size()) begin
          next_prompt(trial);
          index++;
          wait_clocks(gap - 1);
        end else if (trial.result_seen && trial.record_seen) begin
          running.delete(index);
        end else begin
          index++;
          if (index >= running.size()) @(negedge core_clk);
        end
      end
    end
    $fclose(in_file);
    $fclose(rate_out);
    rate_out = 0;
  endtask

  function automatic bit place_trial(sync_trial trial, ref sync_trial running[$]);
    bit long_running = 0;
    int channel = -1;
    foreach (running[i]) if (running[i].len > SHORT_REGION) long_running = 1;
    if (trial.len > SHORT_REGION && (long_running || sync_mgr_long_busy)) return 0;
    for (int candidate = 0; candidate < NUM_CHANNELS; candidate++) begin
      if (active[candidate] == null && !channel_taken(running, candidate)) begin
        channel = candidate;
        break;
      end
    end
    if (channel < 0) return 0;
    trial.channel = channel;
    trial.slot = (trial.len > SHORT_REGION) ? LONG_SLOT : channel;
    running.push_back(trial);
    return 1;
  endfunction

  function automatic bit channel_taken(sync_trial running[$], int channel);
    foreach (running[i]) if (running[i].channel == channel) return 1;
    return 0;
  endfunction

  int tests_passed = 0;
  int tests_failed = 0;

  task automatic run_case(string name, int rounds);
    int failures_before = failures;
    case (name)
      "random": test_random(rounds);
      "tied_peaks": test_tied_peaks();
      "cancel": test_cancel();
      "long_busy": test_long_busy();
      "task_change": test_task_change();
      "generation_start": test_generation_start();
      "same_clock_burst": test_same_clock_and_burst();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", name));
    endcase
    wait_clocks(100);
    foreach (active[channel]) begin
      if (active[channel] != null)
        fail($sformatf("%s: channel %0d job never finished", name, channel));
      active[channel] = null;
    end
    if (failures == failures_before) begin
      tests_passed++;
      $display("PASS %s", name);
    end else begin
      tests_failed++;
      $display("FAIL %s", name);
    end
  endtask

  // Main
  initial begin
    string test_name;
    string in_name;
    string out_name;
    int rounds = 20;
    int gap = 3;
    foreach (code_words[i]) code_words[i] = {$urandom(), $urandom()};
    foreach (epoch_clock[i]) epoch_clock[i] = 1000 * i;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("gap=%d", gap));
    idle_inputs();
    #3;
    reset_dut();

    if (test_name == "rate") begin
      watchdog_limit = 64'd4_000_000_000;
      result_ready_percent = 90;
      if (!$value$plusargs("in=%s", in_name) || !$value$plusargs("out=%s", out_name)) begin
        fail("rate mode needs +in= and +out=");
      end else begin
        run_rate(in_name, out_name, gap);
      end
      tests_passed = (failures == 0) ? 1 : 0;
      tests_failed = (failures == 0) ? 0 : 1;
    end else begin
      string cases[$];
      if (test_name == "all" || test_name == "random") cases.push_back("random");
      if (test_name == "all" || test_name == "corners") begin
        cases = '{
            "tied_peaks",
            "cancel",
            "long_busy",
            "task_change",
            "generation_start",
            "same_clock_burst",
            "reset"
        };
        if (test_name == "all") cases.push_front("random");
      end
      if (cases.size() == 0) cases.push_back(test_name);
      foreach (cases[i]) run_case(cases[i], rounds);
    end

    $display("%0d results checked, %0d checks", completed, checks);
    if (checks == 0) begin
      fail("no check ran");
      tests_failed++;
    end
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
