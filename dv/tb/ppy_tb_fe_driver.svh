// Front-end driver: sums the signals, adds noise, quantizes and tracks sample time
class ppy_tb_fe_driver;
  virtual ppy_tb_fe_if       vif;
  ppy_model                  model;
  ppy_tb_rng                 noise_rng;
  ppy_tb_rng                 junk_rng;
  ppy_tb_signal              signals            [$];

  real                       noise_sigma;
  bit                        two_bit;
  bit                        enable;
  bit                        core_accepting;
  int unsigned               idle_percent;

  // Generator time counts presented samples; core time counts accepted ones
  longint unsigned           generator_time;
  longint unsigned           core_time;
  longint                    generator_offset;
  longint unsigned           samples_accepted;
  longint unsigned           blocks_pushed;
  bit                        pending_gap;
  event                      block_done;

  // Port values for the next front-end clock, driven by the testbench top
  bit                        drive_valid;
  bit                  [3:0] drive_i;
  bit                  [3:0] drive_q;

  local bit                  presented;
  local longint unsigned     presented_time;
  local bit                  resync;
  local bit            [3:0] presented_i;
  local bit            [3:0] presented_q;
  local bit                  dropped_since_last;

  localparam real SampleRate = 40.92e6;

  function new(virtual ppy_tb_fe_if port, ppy_model scoreboard, longint unsigned seed);
    vif = port;
    model = scoreboard;
    noise_rng = new(seed ^ 64'h0123_4567);
    junk_rng = new(seed ^ 64'h89ab_cdef);
    noise_sigma = 3.0;
    two_bit = 0;
    enable = 0;
    core_accepting = 0;
    idle_percent = 0;
    generator_time = 0;
    core_time = 0;
    generator_offset = 0;
    samples_accepted = 0;
    blocks_pushed = 0;
    pending_gap = 0;
    presented = 0;
    resync = 0;
    dropped_since_last = 0;
  endfunction

  // Core reset: nothing accepted until the core is back and the generator restarts
  function void core_reset();
    core_accepting = 0;
    core_time = 0;
    dropped_since_last = 0;
  endfunction

  // After the core came back: sample 0 is the next one accepted
  function void core_restart(longint unsigned seed);
    noise_rng = new(seed ^ 64'h0123_4567);
    junk_rng = new(seed ^ 64'h89ab_cdef);
    generator_time = 0;
    core_time = 0;
    generator_offset = 0;
    resync = 0;
    pending_gap = dropped_since_last;
    dropped_since_last = 0;
    core_accepting = 1;
  endfunction

  // Front-end reset: the partial block is lost and its sample times are reused. The samples
  // presented while the reset is low are lost too, so the offset is taken again from the first
  // sample accepted after it.
  function void fe_reset();
    core_time = core_time - (core_time % 1024);
    generator_offset = longint'(generator_time) - longint'(core_time);
    pending_gap = 1;
    resync = 1;
  endfunction

  function int unsigned block_offset();
    return int'(core_time % 1024);
  endfunction

  function real time_of(longint unsigned sample_time);
    return real'(longint'(sample_time) + generator_offset) / SampleRate;
  endfunction

  local function bit [3:0] quantize(real level);
    int  magnitude;
    bit  sign = level < 0.0;
    real absolute = sign ? -level : level;
    if (two_bit) begin
      magnitude = absolute >= 2.0 ? 1 : 0;
      return {2'(junk_rng.below(4)), sign, magnitude[0]};
    end
    magnitude = int'($floor(absolute / 2.0));
    if (magnitude > 7) magnitude = 7;
    return {sign, magnitude[2:0]};
  endfunction

  local function void make_sample(output bit [3:0] i_code, output bit [3:0] q_code);
    real t = real'(generator_time) / SampleRate;
    real re = noise_sigma * noise_rng.gauss();
    real im = noise_sigma * noise_rng.gauss();
    foreach (signals[n]) signals[n].add_to(t, re, im);
    i_code = quantize(re);
    q_code = quantize(im);
    generator_time++;
  endfunction

  // The model takes every sample as the core accepts it, so its view of time keeps up. The
  // edge time lets the model place command checks against the block schedule.
  local function void accept();
    if (resync) begin
      generator_offset = longint'(presented_time) - longint'(core_time);
      resync = 0;
    end
    model.push_sample(core_time, presented_i, presented_q, pending_gap, $realtime);
    pending_gap = 0;
    core_time++;
    samples_accepted++;
    if (core_time % 1024 == 0) begin
      blocks_pushed++;
      ->block_done;
    end
  endfunction

  // The port values are left for an always block in the testbench top to assign, because a
  // nonblocking assignment through a virtual interface costs a forked process every clock.
  task automatic run();
    vif.valid = 0;
    vif.i = '0;
    vif.q = '0;
    drive_valid = 0;
    drive_i = '0;
    drive_q = '0;
    forever begin
      @(posedge vif.clk);
      if (presented) begin
        if (vif.rst_n && core_accepting) accept();
        else if (!core_accepting) dropped_since_last = 1;
      end
      presented = enable && !idle_now();
      if (presented) begin
        bit [3:0] i_code, q_code;
        presented_time = generator_time;
        make_sample(i_code, q_code);
        presented_i = i_code;
        presented_q = q_code;
        drive_i = i_code;
        drive_q = q_code;
      end else begin
        drive_i = 4'(junk_rng.below(16));
        drive_q = 4'(junk_rng.below(16));
      end
      drive_valid = presented;
    end
  endtask

  local function bit idle_now();
    return idle_percent != 0 && junk_rng.percent(idle_percent);
  endfunction
endclass
